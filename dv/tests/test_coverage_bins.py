# Credit stall coverage

import cocotb

from tb import tlp as T
from tb.bringup import bring_up, bar0, finish, ALLOWED_RIDS
from tb.env import Env
from tb.model import NPH_INIT
from tb.stream import DATA_MOD

CPLD = 5
WIN_CTRL = 0x004
FIRST_TAG = 0x40
EXTRA_READS = 8
HOLD_CYCLES = 300
STALL_BINS = ("credit stall: transmit CPLD", "credit stall: receive NPH")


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
