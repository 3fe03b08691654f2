# Timeout answer window

import cocotb

from tb import tlp as T
from tb.bringup import finish, ALLOWED_RIDS, BAR2_BASE
from tb.contain import (Answers, UsableMonitor, check_completion_set, check_idle_occupancy, contain_setup, counter_raw,
                        wait_answers)
from tb.env import Env
from tb.model import EVT_CPL_TIMEOUT
from tb.peer import HeldPeer
from tb.readmodel import answer_window, timeout_ticks, ANSWER_SLACK_CYCLES, CYCLES_PER_US

TIMEOUT_US = 10
QUARANTINE_US = 1
READS = 300
READ_BYTES = 256
# The requester keeps the reset MPS, so each all-ones answer leaves as two completions
REQUESTER_MPS = 128
FIRST_TAG = 0x40
TAGS = 256


def infinite_credits(env):
    for side in (env.a, env.b):
        side.tx_fc_inf = (True,) * 6


async def timeout_window(env, mode):
    """Reads to a silent peer, each answered within 2 us after its timeout, counted from its first ingress beat."""
    infinite_credits(env)
    await contain_setup(env, mps=REQUESTER_MPS, mrrs=READ_BYTES, timeout_us=TIMEOUT_US, quarantine_us=QUARANTINE_US,
                        mode=mode)
    monitor = UsableMonitor(env)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    name = "all-ones" if mode & 1 else "completer-abort"
    env.log.info("%d reads of %d bytes to a silent peer, CPL_TIMEOUT %d us (%d ticks), QUARANTINE %d us, %s mode",
                 READS, READ_BYTES, TIMEOUT_US, timeout_ticks(TIMEOUT_US), QUARANTINE_US, name)

    # Send every read back to back
    reads = [env.a.inject(T.mem_read(BAR2_BASE[0] + READ_BYTES * number, READ_BYTES, rid=ALLOWED_RIDS[number % 3],
                                     tag=FIRST_TAG + number // 3)) for number in range(READS)]
    window = TIMEOUT_US * CYCLES_PER_US + ANSWER_SLACK_CYCLES
    await wait_answers(env, answers, reads, 3 * window, "the timeout answers")

    # Judge each first completion beat against its first ingress beat
    early = late = None
    outside = []
    for raw in reads:
        first = min(cpl.first_beat_cycle for cpl in answers.of(raw))
        start, stop = answer_window(raw.first_beat_cycle, TIMEOUT_US)
        early = first - start if early is None else min(early, first - start)
        late = stop - first if late is None else min(late, stop - first)
        if not start <= first <= stop:
            outside.append((raw, first - raw.first_beat_cycle))
    arrivals = sorted(raw.first_beat_cycle for raw in reads)
    env.log.info("reads arrived from cycle %d, the 256th in cycle %d, the last in cycle %d", arrivals[0],
                 arrivals[TAGS - 1], arrivals[-1])
    env.log.info("%s mode: answers from timeout + %d cycles to timeout + 2 us - %d cycles (negative is outside)",
                 name, early, late)
    env.check(not outside, "%d of %d reads answered outside %d to %d cycles after their first beat, first %r after "
              "%d cycles" % (len(outside), READS, TIMEOUT_US * CYCLES_PER_US, window,
                             outside[0][0] if outside else None, outside[0][1] if outside else 0))

    # Every read ends once, and every tag comes back after its quarantine
    for raw in reads:
        check_completion_set(env, raw, answers.of(raw), "timed out")
    peer.held.clear()
    await env.cycles(2 * QUARANTINE_US * CYCLES_PER_US + 2 * TAGS)
    await env.quiesce(max_cycles=20000)
    env.check(await counter_raw(env, 1, EVT_CPL_TIMEOUT) == READS, "CPL_TIMEOUT of b is not %d" % READS)
    await check_idle_occupancy(env)
    peer.stop()
    monitor.stop()
    await finish(env)


@cocotb.test()
async def test_timeout_window_all_ones(dut):
    """300 reads to a silent peer in all-ones mode are answered between the timeout and 2 us later."""
    env = Env(dut, watchdog=100000)
    await timeout_window(env, mode=1)


@cocotb.test()
async def test_timeout_window_abort(dut):
    """300 reads to a silent peer in completer-abort mode are answered between the timeout and 2 us later."""
    env = Env(dut, watchdog=100000)
    await timeout_window(env, mode=0)
