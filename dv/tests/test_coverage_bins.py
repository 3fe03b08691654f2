# Credit stall and ordering bypass coverage

import cocotb

from tb import tlp as T
from tb.bringup import bring_up, bar0, finish, ALLOWED_RIDS, BAR2_BASE
from tb.env import Env
from tb.model import NPH_INIT
from tb.soak import enable_ido
from tb.stream import DATA_MOD
from test_posted_cases import hold_posted, release_posted
from test_read_cases import Read, completions_for, read_setup

CPLD = 5
WIN_CTRL = 0x004
FIRST_TAG = 0x40
EXTRA_READS = 8
HOLD_CYCLES = 300
STALL_BINS = ("credit stall: transmit CPLD", "credit stall: receive NPH")
RO_BIN = "ordering: Relaxed Ordering completion passed a posted write"
IDO_BIN = "ordering: ID-based Ordering read passed a posted write"
IDO_CPL_BIN = "ordering: ID-based Ordering completion passed a posted write"
IDO_DW0 = T.dw0(0, 0, 0, attr=T.ATTR_IDO)
HELD_WRITES = 6
BYPASS_READS = 4


@cocotb.test()
async def test_local_reads_wait_for_cpld(dut):
    """BAR0 reads from side a wait for CPLD credit until they hold every NPH credit of side a."""
    env = Env(dut, watchdog=100000)
    env.a.tx_fc_init = [64, 1024, 32, 256, 0, 64]
    env.a.tx_fc_inf = (False, False, False, False, True, False)
    await bring_up(env)
    side = env.a

    # Withhold CPLD credit on side a
    side.tx.mode[CPLD] = "starve"
    side.tx.release(CPLD)
    side.tx.limit[CPLD] = side.tx.consumed[CPLD]
    env.log.info("CPLD credit of side a withheld at %d", side.tx.limit[CPLD])

    # Send more BAR0 reads than side a has NPH credits
    count = NPH_INIT + EXTRA_READS
    for number in range(count):
        side.inject(T.mem_read(bar0(env, 0) + WIN_CTRL, 4, ALLOWED_RIDS[0], FIRST_TAG + number))
    await env.wait_for(lambda: all(env.fcov.counts[name] for name in STALL_BINS), 4000,
                       "a transmit CPLD stall and a receive NPH stall on side a")
    waiting = len(side.rx.queue)
    env.log.info("%d reads sent, %d wait for NPH credit", count, waiting)

    # Hold the stall, since no NPH credit may return while its local completion is held
    await env.cycles(HOLD_CYCLES)
    env.check(len(side.rx.queue) == waiting, "NPH credit returned with every local completion held (%d reads "
              "waiting, then %d)" % (waiting, len(side.rx.queue)))

    # Return the credit and let the model account for every completion
    side.tx.mode[CPLD] = "free"
    side.tx.limit[CPLD] = (side.tx.consumed[CPLD] + side.tx_fc_init[CPLD]) % DATA_MOD
    env.log.info("CPLD credit of side a returned")
    await finish(env)


@cocotb.test()
async def test_ordering_bypasses(dut):
    """Relaxed Ordering completions and ID-based Ordering reads pass posted writes held for PH credit."""
    env = Env(dut, watchdog=150000)
    tags, peer, requester = await read_setup(env)

    # Hold writes from b toward a, then answer Relaxed Ordering reads from a behind them
    hold_posted(env.a)
    for number in range(HELD_WRITES):
        env.b.inject(T.mem_write(BAR2_BASE[1] + 0xA_0000 + 0x100 * number, bytes([number]) * 64,
                                 rid=ALLOWED_RIDS[0]))
    await env.cycles(100)
    reads = [Read(env, tags, 2, 0xA_8000 + 0x100 * number, 16, attr=T.ATTR_RO) for number in range(BYPASS_READS)]
    for read in reads:
        env.a.inject(read.raw)
    await env.wait_for(lambda: env.fcov.counts[RO_BIN], 3000, "a Relaxed Ordering completion ahead of the writes")
    env.log.info("Relaxed Ordering completions passed %d writes held toward a", HELD_WRITES)
    release_posted(env.a)
    await env.quiesce()

    # Hold writes from a toward b, then send ID-based Ordering reads of other requesters behind them
    hold_posted(env.b)
    for number in range(HELD_WRITES):
        env.a.inject(T.mem_write(BAR2_BASE[0] + 0xB_0000 + 0x100 * number, bytes([number]) * 64,
                                 rid=ALLOWED_RIDS[2]))
    await env.cycles(100)
    reads = [Read(env, tags, 2, 0xB_8000 + 0x100 * number, 16, attr=T.ATTR_IDO) for number in range(BYPASS_READS)]
    for read in reads:
        if read.rid != ALLOWED_RIDS[2]:
            env.a.inject(read.raw)
    await env.wait_for(lambda: env.fcov.counts[IDO_BIN], 3000, "an ID-based Ordering read ahead of the writes")
    env.log.info("ID-based Ordering reads passed %d writes held toward b", HELD_WRITES)
    release_posted(env.b)
    await env.quiesce()

    # Hold writes from b toward a again, then answer ID-based Ordering reads with IDO set in the completions
    await enable_ido(env, 0)
    hold_posted(env.a)
    peer.auto = False
    for number in range(HELD_WRITES):
        env.b.inject(T.mem_write(BAR2_BASE[1] + 0xC_0000 + 0x100 * number, bytes([number]) * 64,
                                 rid=ALLOWED_RIDS[0]))
    reads = [Read(env, tags, 2, 0xC_8000 + 0x100 * number, 16, attr=T.ATTR_IDO) for number in range(BYPASS_READS)]
    for read in reads:
        env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == len(reads), 2000, "the sub-requests on side b")
    await env.cycles(100)
    for request in peer.waiting:
        for completion in completions_for(request, peer.split, peer.completer):
            completion.dws[0] |= IDO_DW0
            env.b.inject(completion)
    peer.waiting = []
    await env.wait_for(lambda: env.fcov.counts[IDO_CPL_BIN], 3000,
                       "an ID-based Ordering completion ahead of the writes")
    env.log.info("ID-based Ordering completions passed %d writes held toward a", HELD_WRITES)
    release_posted(env.a)
    peer.auto = True
    await finish(env)
