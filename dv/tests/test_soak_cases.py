# Directed cases from the soak

import os

import cocotb

import test_soak
from tb import tlp as T
from tb.bringup import attach_memory, bring_up, finish, set_device_control, ALLOWED_RIDS, BAR2_BASE
from tb.contain import check_idle_occupancy, program_timeouts, relink, take_down
from tb.env import Env
from tb.stream import HDR_MOD

MPS = 256
MRRS = 512
# Finite transmit credits, so that completions toward a side can be held
TX_CREDITS = (16, 256, 8, 64, 16, 128)
CPLH = 4
FLUSH_CYCLES = 2048
ANSWER_CYCLES = 1500
# Pieces of each read allowed to leave toward the requester before its link goes down
GRANTS = (0, 1, 2)
# Reads after the relink, enough to hand out every tag again
TAG_READS = 300


def hold_completions(side, grant):
    """Let only grant more completion headers leave toward the side."""
    side.tx.mode[CPLH] = "starve"
    side.tx.release(CPLH)
    side.tx.limit[CPLH] = (side.tx.consumed[CPLH] + grant) % HDR_MOD


@cocotb.test()
async def test_requester_down_after_reads_complete(dut):
    """A's link goes down while reads from A have every completion back and wait for CPLH toward A.

    Every tag of those reads must be freed and OCC_TAGS must read 0 again, and the tracker must not keep a tag
    that owes a record.
    """
    env = Env(dut, watchdog=400000)
    attach_memory(env)
    for side in (env.a, env.b):
        side.tx_fc_init = list(TX_CREDITS)
        side.tx_fc_inf = (False,) * 6
    await bring_up(env, mps=(MPS.bit_length() - 8,) * 2)
    for index in range(2):
        await set_device_control(env, index, mps=MPS, mrrs=MRRS)
    await program_timeouts(env, timeout_us=10, quarantine_us=10, mode=0)
    env.b.cpl_split_rcb = 128
    await env.quiesce()

    tag = 0x40
    for grant in GRANTS:
        env.log.info("case: completions held toward a with %d pieces let through, then a goes down", grant)

        # Reads of three sub-requests each from a, answered in full by b
        hold_completions(env.a, grant)
        reads = []
        for number in range(4):
            read = T.mem_read(BAR2_BASE[0] + 0x6E540 + 0x1000 * number, 512, rid=ALLOWED_RIDS[0], tag=tag)
            tag += 1
            reads.append(env.a.inject(read))
        await env.cycles(ANSWER_CYCLES)
        states = [sub.state for read in env.model.reads.open_reads if read.index == 0 for sub in read.subs]
        env.log.info("sub-request states before the link-down: %s", states)

        # Requester link-down with the pieces still queued
        await take_down(env, 0, hot=False)
        env.a.tx.mode[CPLH] = "free"
        await env.cycles(FLUSH_CYCLES)
        await relink(env, 0, mps=MPS, mrrs=MRRS)

        # New reads from a take the tags again
        for number in range(TAG_READS):
            env.a.inject(T.mem_read(BAR2_BASE[0] + 0x80000 + 0x100 * number, 64, rid=ALLOWED_RIDS[1], tag=tag))
            tag += 1
        await env.quiesce(max_cycles=20000)
        await check_idle_occupancy(env, what="after a's link-down with %d pieces let through" % grant)
    await finish(env)


@cocotb.test()
async def test_soak_seed_9_round_1(dut):
    """The first soak round on stimulus seed 9, where a's link goes down with reads from a in flight.

    About 4,900 cycles later the port checker of the A2B tracker finds a tag that owes a record and gets none
    (a_record_due), and the simulator stops. The same happens on seeds 1 and 6 after a link-down of a.
    """
    os.environ["MKB_SEED"] = "9"
    test_soak.ROUNDS = 1
    await test_soak.test_soak.func(dut)
