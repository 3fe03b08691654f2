# Directed cases from the soak

import os
import random

import cocotb

import test_soak
from tb import tlp as T
from tb.bringup import (attach_memory, bring_up, finish, random_write, read_counters, set_device_control,
                        ALLOWED_RIDS, BAR2_BASE)
from tb.contain import check_idle_occupancy, program_timeouts, relink, take_down
from tb.ecc import find_ring_rams, request, stored_word
from tb.env import Env
from tb.model import EVT_ECC_UNCOR
from tb.stream import HDR_MOD
from test_top import hold_posted, release_posted, wait_ends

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


@cocotb.test()
async def test_soak_seed_1_round_6(dut):
    """The first six soak rounds on stimulus seed 1, where round 6 takes a down by a hot reset with reads in flight.

    A read of the old link went on allocating its last sub-requests after a was up again, and the A2B tracker
    cancelled each one without a record. The port checker stopped here (a_alloc_owed) until it exempted every
    later sub-request of a read of an earlier link. The splitter now discards such a read at the down.
    """
    os.environ["MKB_SEED"] = "1"
    test_soak.ROUNDS = 6
    await test_soak.test_soak.func(dut)


@cocotb.test()
async def test_soak_seed_6_round_7(dut):
    """The first seven soak rounds on stimulus seed 6, where round 7 takes a down by a hot reset with reads in flight.

    Every tag of a's reads must get its record after the pulse. On the tree before the tracker took the cycle
    after an originator link-down as down, and before the completion lanes registered their context words, the
    port checker of the A2B tracker found a record overdue here (a_record_due).
    """
    os.environ["MKB_SEED"] = "6"
    test_soak.ROUNDS = 7
    await test_soak.test_soak.func(dut)

@cocotb.test()
async def test_soak_seed_10_round_2(dut):
    """The first two soak rounds on stimulus seed 10, where round 2 takes a down by a hot reset with reads in flight.

    As on seed 1 in round 6, a read of the old link allocated eight more tags after a was up again, each
    cancelled without a record, which the port checker had to exempt. The splitter now discards such a read
    at the down.
    """
    os.environ["MKB_SEED"] = "10"
    test_soak.ROUNDS = 2
    await test_soak.test_soak.func(dut)

@cocotb.test()
async def test_soak_seed_4_round_3(dut):
    """The first three soak rounds on stimulus seed 4, where a complete B2A tag is freed by the abort of its read.

    In completer-abort mode the last 64-byte completion of a sub-request of a read from b arrives 26 cycles before
    the read's timeout in the model's bound and completes its tag. An earlier sub-request then times out, and the
    abort of the chain frees the complete tag at once, so it leaves on a again about 1,200 cycles later. The model
    used to take the CA answer as a loss of that completion and stopped here at the tag reuse check.
    """
    os.environ["MKB_SEED"] = "4"
    test_soak.ROUNDS = 3
    await test_soak.test_soak.func(dut)


@cocotb.test()
async def test_soak_seed_8_round_8(dut):
    """All eight soak rounds on stimulus seed 8, where writes from b wait in mkb_tx of a at a link-down of a.

    At the link-down of round 5 six writes from b are still queued toward a. Side b's PEER_DROP used to read 323
    where the model predicts 328, because mkb_tx threw away the writes it had taken without counting them.
    """
    os.environ["MKB_SEED"] = "8"
    test_soak.ROUNDS = 8
    await test_soak.test_soak.func(dut)


@cocotb.test()
async def test_soak_seed_15_round_2(dut):
    """The first two soak rounds on stimulus seed 15, where a completion meets the timeout behind the abort.

    In round 1, in completer-abort mode, the only completion of sub-request 10 of a 3,950-byte read from b enters
    on a 10 cycles before the earliest cycle at which the read can fail, while sub-request 7 never gets one. The
    CA answer names sub-request 7, and the tag of sub-request 10 leaves on a again about 1,060 cycles later, with
    no CPL_UNEXP counted. The model used to take the completion as lost and stopped here at the tag reuse check.
    """
    os.environ["MKB_SEED"] = "15"
    test_soak.ROUNDS = 2
    await test_soak.test_soak.func(dut)


@cocotb.test()
async def test_soak_seed_18_round_8(dut):
    """All eight soak rounds on stimulus seed 18, where writes from b arrive just after b's MPS is raised.

    After the relink of b in round 8 the host of b raised its MPS to 256 bytes in cycle 91,007 and sent two
    256-byte writes to unmapped addresses in cycles 91,010 and 91,013, before that configuration write had
    completed. The model took the new MPS from the write's arrival and predicted two URs, while the bridge
    dropped both writes as malformed, which the specification allows. The stimulus now keeps to the lower MPS
    until the write has completed.

    With --keep-going b's CPL_UNEXP also read 17 where the model predicted 14. In round 1 a late answer of three
    completions for tag 3, an orphan of an aborted read from a, entered b 119 cycles after the read's nominal
    timeout. The sweep had quarantined the orphan 11 cycles before, so all three were unexpected, while the model
    accepted them for certain. It now leaves the count open for an orphan answered once its stamp can have run
    out.
    """
    os.environ["MKB_SEED"] = "18"
    test_soak.ROUNDS = 8
    await test_soak.test_soak.func(dut)


async def flip_as_written(env, ram, value, max_cycles=400):
    """Flip two bits of the DW value in the first ring write that carries it, at the edge that writes it."""
    width = len(ram.wdata)
    for _ in range(max_cycles):
        await env.next_cycle()
        if not int(ram.we.value):
            continue
        data = ram.wdata.value.to_unsigned()
        for position in range(width - 31):
            if (data >> position) & 0xFFFFFFFF == value:
                line = ram.waddr.value.to_unsigned()
                mask = (1 << (position + 3)) | (1 << (position + 21))
                request(ram, line, mask)
                await env.cycles(2)

                # Flip the stored word directly if the port missed the write
                if stored_word(ram, line) not in (None, data ^ mask):
                    env.log.warning("ring line %d not corrupted through the port, flipping the stored word", line)
                    ram.mem[line].value = data ^ mask
                env.log.info("bits %d and %d of ring line %d flipped as it was written", position + 3,
                             position + 21, line)
                return line
    return None


async def first_line_error(env, write, ram, cut_through):
    """Double-bit error in the first ring line of one write toward b, alone in the ring."""
    board = env.scoreboard
    delivered = board.matched[1]
    nullified = board.nullified[1]
    # Expect the write poisoned with its full payload, never nullified
    write.expect_poison = True
    if cut_through:
        write.tail_delay = 60
    else:
        hold_posted(env.b)
    task = cocotb.start_soon(flip_as_written(env, ram, write.dws[write.hdr_dw]))
    env.a.inject(write)
    line = await task
    env.check(line is not None, "payload DW 0 of the write was never written into the ring")
    await wait_ends(env, [write], 200)
    if not cut_through:
        await env.cycles(40)
        env.check(board.matched[1] == delivered, "the write left although b granted no posted header credit")
        release_posted(env.b)

    # Count the line once on a
    env.model.event(0, EVT_ECC_UNCOR)
    await env.quiesce()
    env.check(board.matched[1] == delivered + 1, "%d writes arrived on b, expected the poisoned one" % (
        board.matched[1] - delivered))
    env.check(board.nullified[1] == nullified, "the write was nullified, although only its first line failed")
    await read_counters(env)


@cocotb.test()
async def test_first_line_double_error(dut):
    """A double-bit error in the first ring line of a write poisons it, stored or cut through."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 2))
    ram = find_ring_rams(env)["a2b"]
    # Random payload words, so that payload DW 0 is found in the ring at its own position only
    payload = random.Random(5).randbytes(512)
    for number, cut_through in enumerate((False, True)):
        env.log.info("case: first ring line of a %s 512-byte write", "cut-through" if cut_through else "stored")
        write = T.mem_write(BAR2_BASE[0] + 0x3000 + 0x1000 * number, payload, rid=0x0100)
        await first_line_error(env, write, ram, cut_through)

        # Send good writes behind it
        for _ in range(8):
            env.a.inject(random_write(0, max_bytes=512))
        await env.quiesce()
    await finish(env)
