# Receive credit initialization

import random

import cocotb

from tb import tlp as T
from tb.bringup import attach_memory, bring_up, finish, ALLOWED_RIDS, BAR2_BASE, DEVICE
from tb.contain import relink
from tb.env import Env
from tb.model import PD_MAX, PH_MAX

WRITE_BYTES = 512
FIRST_WRITES = 80
SPAD_COUNT = 16
# Cycles between the rise of init_valid and link_up in the final flow-control initialization
INIT_WINDOW = 400
# The first of two relinks samples once the advertisement of a full buffer has settled
RELINK_SAMPLE = 4
RELINK_HOLD = 2
SECOND_DOWN_CYCLES = 2000
RELEASE_CYCLES = 500
SETTLE_CYCLES = 60
# Cycles from the read's beat to the pulse, around the cycle in which the read enters the read queue
PULSE_OFFSETS = range(2, 9)
PULSE_WATCH_CYCLES = 300
RAW_TAG = 0x80


def hold_ready(side):
    side.tx.stall_cycles = 1 << 40


def release_ready(side):
    side.tx.stall_cycles = 0


def window_writes(count):
    return [T.mem_write(BAR2_BASE[0] + WRITE_BYTES * number, bytes([number]) * WRITE_BYTES, rid=ALLOWED_RIDS[0])
            for number in range(count)]


async def send_until_stalled(env, side, writes):
    """Queue writes on a side and wait until the partner's credits stop them."""
    for raw in writes:
        side.inject(raw)
    ended = -1
    while True:
        await env.cycles(SETTLE_CYCLES)
        now = sum(raw.done_cycle is not None for raw in writes)
        if now == ended:
            return now
        ended = now


def partner_holds(side):
    return ((side.rx.limit[0] - side.rx.consumed[0]) % 256, (side.rx.limit[1] - side.rx.consumed[1]) % 4096)


async def advertisement_case(dut, downs, earliest, latest):
    """Writes from a held toward b across one or two link-downs of a. The partner takes the last advertisement
    between earliest and latest cycles after init_valid rises and raises link_up at the end of the window."""
    env = Env(dut, watchdog=200000)
    sample_after = random.randint(earliest, latest)
    await bring_up(env, mps=(2, 2))
    side = env.a
    faults = side.watch_advertisement()

    # Fill the posted buffer toward b
    hold_ready(env.b)
    taken = await send_until_stalled(env, side, window_writes(FIRST_WRITES))
    env.log.info("%d of %d writes of %d bytes taken by side a, partner holds %d PH %d PD", taken, FIRST_WRITES,
                 WRITE_BYTES, *partner_holds(side))

    # Take a down and up once more with its buffer still full
    if downs == 2:
        env.log.info("first link-down of side a at cycle %d", env.cycle)
        side.link_down()
        await side.link_up_after(RELINK_SAMPLE, RELINK_HOLD)
        env.log.info("side a up at cycle %d with %s", side.link_up_cycle, side.init_values[:4])

        # Spend the partner's credits on scratchpad writes, which wait behind the held writes
        # The windows of a stay closed, because their BAR0 setup would also wait behind the held writes.
        await side.rc.enumerate(timeout=20, timeout_unit="us")
        device = side.rc.find_device(DEVICE)
        env.check(device is not None, "a: root complex did not find the function again")
        await device.enable_device()
        base = env.model.function[0].bar_base(0)
        count = min(partner_holds(side))
        writes = [T.mem_write(base + 0x500 + 4 * (number % SPAD_COUNT), bytes([number]) * 4, rid=ALLOWED_RIDS[0])
                  for number in range(count)]
        taken = await send_until_stalled(env, side, writes)
        env.log.info("%d scratchpad writes taken, partner holds %d PH %d PD", taken, *partner_holds(side))
        await env.cycles(SECOND_DOWN_CYCLES)

    # Let the old writes drain while the partner initializes
    env.log.info("link-down of side a at cycle %d", env.cycle)
    side.link_down()
    release_at = env.cycle + (RELEASE_CYCLES if downs == 2 else 2)

    def release(cycle):
        if cycle >= release_at:
            env.hooks.remove(release)
            release_ready(env.b)
            env.log.info("side b takes beats again from cycle %d", cycle)
    env.hooks.append(release)
    await side.link_up_after(sample_after, INIT_WINDOW - sample_after, max_cycles=RELEASE_CYCLES + 2000)
    env.log.info("partner sampled %s in cycle %d, %d cycles after init_valid rose, and link_up rose in cycle %d",
                 side.init_values[:4], side.init_cycle, sample_after, side.link_up_cycle)

    # Check what the partner holds at quiescence
    await env.quiesce()
    holds = partner_holds(side)
    env.log.info("partner of side a holds %d PH %d PD at quiescence", *holds)
    env.check(holds == (PH_MAX, PD_MAX), "partner of side a holds %d PH %d PD at quiescence, expected %d PH %d PD" % (
        holds + (PH_MAX, PD_MAX)))
    env.check(not faults, "%d advertisement faults while side a was down, first in cycle %d: %s" % (
        (len(faults),) + (faults[0] if faults else (0, ""))))
    await finish(env)


@cocotb.test()
async def test_credit_init_first_cycle(dut):
    """One down of a with writes draining toward b; the partner samples in the first cycle init_valid is high."""
    await advertisement_case(dut, downs=1, earliest=0, latest=0)


@cocotb.test()
async def test_credit_init_later_cycle(dut):
    """One down of a with writes draining toward b; the partner samples 3 to 40 cycles after init_valid rises."""
    await advertisement_case(dut, downs=1, earliest=3, latest=40)


@cocotb.test()
async def test_credit_init_last_cycle(dut):
    """One down of a with writes draining toward b; the partner samples in the last cycle before link_up."""
    await advertisement_case(dut, downs=1, earliest=INIT_WINDOW, latest=INIT_WINDOW)


@cocotb.test()
async def test_credit_init_second_down_first_cycle(dut):
    """Second down of a below the minimum; the partner samples in the first cycle init_valid is high."""
    await advertisement_case(dut, downs=2, earliest=0, latest=0)


@cocotb.test()
async def test_credit_init_second_down_later_cycle(dut):
    """Second down of a below the minimum; the partner samples 3 to 40 cycles after init_valid rises."""
    await advertisement_case(dut, downs=2, earliest=3, latest=40)


async def pulse_trial(env, offset, tag):
    """One 64-byte read from b with hot_reset_b pulsed offset cycles after its beat, then a relink of b."""
    side = env.b
    read = T.mem_read(BAR2_BASE[1] + 0x100 + 0x40 * tag, 64, rid=ALLOWED_RIDS[0], tag=tag)
    trace = []

    # Pulse hot_reset_b and record init_valid from the pulse on
    def watch(cycle):
        if read.done_cycle is not None and cycle == read.done_cycle + offset - 1:
            side.hot_reset()
        if int(side.hot_reset_sig.value) or trace:
            trace.append(int(side.init_valid_sig.value))
    env.hooks.append(watch)
    side.inject(read)
    await env.wait_for(lambda: len(trace) > PULSE_WATCH_CYCLES, PULSE_WATCH_CYCLES + 200, "the hot reset of b")
    env.hooks.remove(watch)
    pulse = read.done_cycle + offset
    env.log.info("read's beat in cycle %d, hot_reset_b in cycle %d, init_valid from the next cycle: %s",
                 read.done_cycle, pulse, "".join(str(bit) for bit in trace[1:16]))

    # Check that init_valid rises at most once from the second cycle after the pulse
    after = trace[2:]
    env.check(1 in after, "m_rxfc_b_init_valid stayed low for %d cycles after the hot reset" % len(after))
    first_high = after.index(1)
    falls = [pulse + 2 + number for number in range(first_high, len(after)) if not after[number]]
    env.check(not falls, "hot reset %d cycles after the read's beat: m_rxfc_b_init_valid high in cycle %d and low "
              "again in %d later cycles, the first %d" % (offset, pulse + 2 + first_high, len(falls),
                                                          falls[0] if falls else 0))

    # Bring b back through a link-down, so that its partner starts from a fresh advertisement
    side.link_down()
    await env.cycles(SETTLE_CYCLES)
    await relink(env, 1)


@cocotb.test()
async def test_hot_reset_init_valid(dut):
    """Hot reset of b a few cycles after the beat of a 64-byte read from b: init_valid rises once."""
    env = Env(dut, watchdog=150000)
    attach_memory(env)
    await bring_up(env)
    for number, offset in enumerate(PULSE_OFFSETS):
        await pulse_trial(env, offset, RAW_TAG + number)
    await finish(env)
