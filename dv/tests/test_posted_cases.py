# Posted buffer credit cases

import random

import cocotb

from tb import tlp as T
from tb.bringup import (bring_up, finish, bar0, bar0_read, attach_memory, open_lookup_window, lut_write, window_span,
                        ALLOWED_RIDS, BAR2_BASE, BAR4_BASE, XLAT2, XLAT4)
from tb.msix import APB_BAR0
from tb.env import Env
from tb.model import EVENT_NAMES, EVT_RX_NULLIFIED, EVT_RX_OVERFLOW, PH_MAX, PD_MAX
from tb.stream import HDR_MOD, DATA_MOD

APB_COUNTER = 0x280
SLOT_BYTES = 0x200
UNIT_BYTES = 16
QUIET_CYCLES = 300
RETURN_CYCLES = 64
TRICKLE_CYCLES = 12
LUT_OFFSET = 0x800
LUT_READ_TAG = 0x80


def hold_posted(side):
    """Freeze the side's posted header limit, so every write toward it waits in the bridge."""
    side.tx.mode[0] = "starve"
    side.tx.release(0)
    side.tx.limit[0] = side.tx.consumed[0]


def release_posted(side):
    side.tx.limit[0] = (side.tx.consumed[0] + side.tx_fc_init[0]) % HDR_MOD
    side.tx.mode[0] = "free"


def partner_held(side):
    """Posted header and data credits that the side's link partner holds, by the shim's metering."""
    rx = side.rx
    return (rx.limit[0] - rx.consumed[0]) % HDR_MOD, (rx.limit[1] - rx.consumed[1]) % DATA_MOD


class WriteSource:
    """Writes from side a, each in its own 512-byte slot of a direct window."""

    def __init__(self, env):
        self.env = env
        self.slot = 0
        self.good = []
        self.nullified = []

    def make(self, size, window=2, offset=0, nullify=False, tail_delay=0):
        base = BAR2_BASE[0] if window == 2 else BAR4_BASE[0]
        address = base + SLOT_BYTES * self.slot + offset
        self.slot += 1
        data = bytes(random.getrandbits(8) for _ in range(size))
        raw = T.mem_write(address, data, rid=random.choice(ALLOWED_RIDS[:3]))
        raw.nullify = nullify
        raw.tail_delay = tail_delay
        self.env.a.inject(raw)
        (self.nullified if nullify else self.good).append(raw)
        return raw

    def small(self, nullify=False):
        size = random.randint(1, 48)
        offset = random.randrange(0, SLOT_BYTES - size)
        return self.make(size, window=random.choice((2, 4)), offset=offset, nullify=nullify)

    def units(self, writes):
        return sum(raw.data_credits() for raw in writes)

    def fill_data(self, remaining):
        """Good writes that take exactly remaining data credits, ending with two short ones."""
        while remaining >= 32 + 2:
            self.make(512, window=random.choice((2, 4)))
            remaining -= 32
        self.make(UNIT_BYTES * (remaining - 1), window=4)
        self.make(UNIT_BYTES)


class StallMonitor:
    """Counts cycles in which side a offers a receive beat and the bridge holds ready low."""

    def __init__(self, side):
        self.valid = side.rx_sig["valid"]
        self.ready = side.rx_sig["ready"]
        self.cycles = 0
        self.longest = 0
        self.run = 0

    def __call__(self, cycle):
        if int(self.valid.value) and not int(self.ready.value):
            self.cycles += 1
            self.run += 1
            self.longest = max(self.longest, self.run)
        else:
            self.run = 0


async def wait_quiet(env, side, quiet=QUIET_CYCLES, max_cycles=30000):
    """Wait until the side's receive stream has taken no beat for quiet cycles."""
    last = side.rx.beats_sent
    still = 0
    for _ in range(max_cycles):
        await env.next_cycle()
        if side.rx.beats_sent != last:
            last = side.rx.beats_sent
            still = 0
            continue
        still += 1
        if still >= quiet:
            return
    env.fail("receive stream of side %s still moving after %d cycles" % (side.name, max_cycles))


async def check_counters(env, expect_overflow):
    """Read RX_NULLIFIED and RX_OVERFLOW of side a; the model compares both."""
    values = {}
    for event in (EVT_RX_NULLIFIED, EVT_RX_OVERFLOW):
        data, _ = await env.a.apb.read(APB_COUNTER + 4 * event)
        values[EVENT_NAMES[event]] = data
    env.log.info("side a counters: %s", ", ".join("%s %d" % item for item in values.items()))
    env.check(values["RX_OVERFLOW"] == expect_overflow, "RX_OVERFLOW reads %d, expected %d" % (
        values["RX_OVERFLOW"], expect_overflow))


def check_advertised(env, what):
    held = partner_held(env.a)
    env.log.info("%s: partner of side a holds %d PH and %d PD", what, *held)
    env.check(held == (PH_MAX, PD_MAX), "%s: partner holds %d PH and %d PD, advertised %d and %d" % (
        what, held[0], held[1], PH_MAX, PD_MAX))


async def drain_phase(env, source, monitor, nullified_before, trickle):
    """Release side b's posted credits and wait until every good write has arrived."""
    board = env.scoreboard

    def waiting():
        return (any(raw.done_cycle is None for raw in source.good)
                or any(not getattr(piece, "optional", False) for piece in board.posted[1]))

    # Grant one posted header at a time, so the buffer frees one slot or piece per step
    steps = 0
    while trickle and waiting():
        env.b.tx.limit[0] = (env.b.tx.limit[0] + 1) % HDR_MOD
        await env.cycles(TRICKLE_CYCLES)
        steps += 1
        if steps > 4 * len(source.good):
            env.fail("writes still wait after %d single header grants on side b" % steps)
    release_posted(env.b)
    await env.quiesce(max_cycles=20000)

    # Nullified writes ended before any header could leave, so none may reach side b
    sent = board.nullified[1] - nullified_before
    env.check(sent == 0, "%d nullified writes were sent toward b although they ended before leaving" % sent)
    env.log.info("drained: %d pieces matched on b, stream held %d cycles (longest %d)",
                 board.matched[1], monitor.cycles, monitor.longest)


def plan_data_credits(source):
    """Nearly fill the buffer, then mix nullified and good writes and spend the last data credits."""
    source.make(64)
    for _ in range(27):
        source.make(512, window=random.choice((2, 4)))

    # Queue a 512-byte nullified write and a small one that ends in the same beat
    source.make(512, window=4, nullify=True)
    source.make(8, nullify=True)
    source.make(256, window=4)

    # Hold the tail of a nullified write so its consumption stays pending for a while
    source.make(192, nullify=True, tail_delay=30)
    source.make(100, offset=2)
    source.make(4, window=4, nullify=True)
    source.fill_data(PD_MAX - source.units(source.good))
    return source.make(UNIT_BYTES)


def plan_data_reserve(source):
    """One 512-byte nullified write, exactly the data reserve, then the partner spends every data credit."""
    source.make(64)
    for _ in range(28):
        source.make(512, window=random.choice((2, 4)))
    source.make(512, window=4, nullify=True, tail_delay=20)
    source.make(12)
    source.make(40, window=4)
    source.fill_data(PD_MAX - source.units(source.good))
    return source.make(UNIT_BYTES)


def plan_header_credits(source):
    """Nearly fill the slots with small writes, then mix in nullified ones and spend the last header credits."""
    source.make(8)
    for _ in range(50):
        source.small()
    source.small(nullify=True)
    source.small(nullify=True)
    source.small()
    source.small(nullify=True)
    source.small()
    source.make(512, nullify=True)
    source.small(nullify=True)
    source.small(nullify=True)
    source.small(nullify=True)
    while len(source.good) < PH_MAX:
        source.small()
    return source.small()


def plan_header_reserve(source):
    """One small nullified write, exactly the header reserve, then the partner spends every header credit."""
    source.make(8)
    for _ in range(40):
        source.small()
    source.small(nullify=True)
    while len(source.good) < PH_MAX:
        source.small()
    return source.small()


async def nullify_phase(env, monitor, name, plan, trickle, expect_hold):
    """Run one plan with side b's posted credits withheld, then release them and check the outcome."""
    env.log.info("%s: side b withholds posted credits", name)
    monitor.cycles = monitor.longest = 0
    hold_posted(env.b)
    source = WriteSource(env)
    nullified_before = env.scoreboard.nullified[1]
    extra = plan(source)
    fill = source.good[:-1]
    good_units = source.units(fill)
    env.log.info("%s: queued %d good writes of %d units and %d nullified writes of %d units", name, len(fill),
                 good_units, len(source.nullified), source.units(source.nullified))

    # Wait until the stream stops, then look at the stalled state
    await wait_quiet(env, env.a)
    taken = [raw for raw in fill if raw.done_cycle is not None]
    env.log.info("%s: stalled with %d of %d good writes (%d units) taken, partner holds %d PH and %d PD, "
                 "stream held %d cycles", name, len(taken), len(fill), source.units(taken), *partner_held(env.a),
                 monitor.cycles)
    env.check(extra.first_beat_cycle is None, "%s: a write beyond the partner's credits was sent" % name)
    if expect_hold:
        env.check(monitor.cycles > 0, "%s: the receive stream was never held, so the buffer was never short" % name)
    await check_counters(env, 0)

    env.log.info("%s: side b %s", name, "grants one posted header every %d cycles" % TRICKLE_CYCLES if trickle
                 else "releases its posted credits")
    await drain_phase(env, source, monitor, nullified_before, trickle)
    check_advertised(env, "after %s" % name)


@cocotb.test()
async def test_overflow_after_nullify(dut):
    """Nullified writes hold buffer space while side b withholds credits; the partner then spends all its credits."""
    env = Env(dut, watchdog=200000)
    await bring_up(env, mps=(2, 0))
    await env.quiesce()
    check_advertised(env, "after bring-up")
    monitor = StallMonitor(env.a)
    env.hooks.append(monitor)

    await nullify_phase(env, monitor, "data credits", plan_data_credits, trickle=False, expect_hold=True)
    await nullify_phase(env, monitor, "data reserve", plan_data_reserve, trickle=False, expect_hold=False)
    await nullify_phase(env, monitor, "header credits", plan_header_credits, trickle=True, expect_hold=True)
    await nullify_phase(env, monitor, "header reserve", plan_header_reserve, trickle=True, expect_hold=False)
    env.hooks.remove(monitor)
    await finish(env)


async def send_beyond_credits(env, raw):
    """Send one write from side a past the shim's credit gate and predict its drop."""
    side = env.a
    model_hook = side.rx.on_accept

    # Count the write as an overflow instead of letting the model forward it
    def accept(accepted):
        if accepted is raw:
            env.model.event(0, EVT_RX_OVERFLOW)
            env.cover["write beyond the partner's credits"] += 1
            return
        model_hook(accepted)

    await env.wait_for(side.rx.idle, 4000, "side a to send every earlier write")
    side.rx.on_accept = accept
    side.rx.credit_gate = False
    side.inject(raw)
    await env.wait_for(lambda: raw.first_beat_cycle is not None, 200, "the write beyond the credits to start")
    side.rx.credit_gate = True
    await env.wait_for(lambda: raw.done_cycle is not None, 400, "the write beyond the credits to end")
    side.rx.on_accept = model_hook


async def overflow_case(env, name, before, overflow_size, overflowed):
    """Spend the partner's credits, send one write beyond them and check it is dropped and refunded."""
    env.log.info("%s: %d writes spend the partner's credits while side b withholds its own", name, len(before))
    hold_posted(env.b)
    source = WriteSource(env)
    for size in before:
        source.make(size)
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in source.good), 8000,
                       "the writes within the credits to end")
    held = partner_held(env.a)
    env.log.info("%s: partner holds %d PH and %d PD", name, *held)
    env.check(held[overflowed] == 0, "%s: partner still holds %d %s credits" % (name, held[overflowed],
                                                                                 ("PH", "PD")[overflowed]))

    # Send one write that needs more credits than the partner holds
    returned = list(env.a.returned)
    write = T.mem_write(BAR2_BASE[0] + SLOT_BYTES * source.slot, bytes(random.getrandbits(8)
                                                                       for _ in range(overflow_size)), rid=0x0100)
    source.slot += 1
    env.log.info("%s: sending a %d-byte write beyond the credits", name, overflow_size)
    await send_beyond_credits(env, write)
    await env.cycles(RETURN_CYCLES)
    refund = [env.a.returned[index] - returned[index] for index in range(4)]
    # The overrun type comes back only as space frees, and side b still withholds its credits
    expect = [1, write.data_credits(), 0, 0]
    expect[overflowed] = 0
    env.log.info("%s: returned %s within %d cycles of the write, expected %s, partner holds %d PH and %d PD",
                 name, refund, RETURN_CYCLES, expect, *partner_held(env.a))
    late = None
    if refund != expect:
        late = "%s: credits returned within %d cycles of the dropped write (PH, PD, NPH, NPD) %s, expected %s" % (
            name, RETURN_CYCLES, refund, expect)
    await check_counters(env, env.model.counters[0][EVT_RX_OVERFLOW])

    # Queue writes behind it; they wait for returns until side b drains the buffer
    for size in (4, 64, 512, 20):
        source.make(size, window=4)
    release_posted(env.b)
    await env.quiesce(max_cycles=20000)
    check_advertised(env, name)
    return late


@cocotb.test()
async def test_overflow_beyond_credits(dut):
    """One posted write beyond the partner's header credits and one beyond its data credits are dropped."""
    env = Env(dut, watchdog=150000)
    await bring_up(env, mps=(2, 2))
    await env.quiesce()
    check_advertised(env, "after bring-up")
    late = [await overflow_case(env, "header credits", [random.randint(1, 48) for _ in range(PH_MAX)], 64, 0),
            await overflow_case(env, "data credits", [512] * (PD_MAX // 32), 4, 1)]
    await finish(env)

    # Check the refund timing last, so that a late refund does not hide the other results
    late = [message for message in late if message]
    env.check(not late, "; ".join(late))


def lut_host_write(env, index, entry, low=None, high=None):
    """BAR0 write of a lookup-table entry from the side's own host: LO, HI, or both as one aligned QW."""
    base = bar0(env, index) + LUT_OFFSET + 8 * entry
    if low is not None and high is not None:
        return T.mem_write(base, low.to_bytes(4, "little") + high.to_bytes(4, "little"), rid=0x0000)
    if low is not None:
        return T.mem_write(base, low.to_bytes(4, "little"), rid=0x0000)
    return T.mem_write(base + 4, high.to_bytes(4, "little"), rid=0x0000)


def segment_read(env, index, segment, tag):
    base, span = window_span(env, index, 1)
    size = span >> 8
    offset = random.randrange(0, size - 256, 4)
    return T.mem_read(base + segment * size + offset, random.choice((4, 64, 200)), rid=ALLOWED_RIDS[0], tag=tag)


async def lut_stream(env, index, segment, count, max_bytes, gap=0):
    """Writes into one segment, spaced gap cycles apart."""
    side = (env.a, env.b)[index]
    writes = []
    for _ in range(count):
        writes.append(side.inject(lut_write(env, index, segment=segment, max_bytes=max_bytes)))
        if gap:
            await env.cycles(gap)
    return writes


@cocotb.test()
async def test_lut_rewrite(dut):
    """A lookup-table entry rewritten while TLPs hit its segment: old or new value, never a mix."""
    env = Env(dut, watchdog=300000)
    attach_memory(env)
    await bring_up(env, mps=(2, 0))
    board = env.scoreboard
    tag = LUT_READ_TAG
    for index in range(2):
        side = (env.a, env.b)[index]
        name = side.name
        max_bytes = (512, 128)[index]
        targets = await open_lookup_window(env, index)
        segment = next(k for k, target in enumerate(targets) if target < 1 << 32 and k > 16)
        original = targets[segment]
        above = XLAT2[index] + 0x5000
        below = XLAT4[index] + 0x7000
        env.log.info("side %s: segment %d maps to %#x", name, segment, original)

        # LO then HI from the side's own host, writes and reads in between
        env.log.info("side %s: host rewrites entry %d LO then HI to %#x", name, segment, above)
        await lut_stream(env, index, segment, 4, max_bytes)
        side.inject(lut_host_write(env, index, segment, low=(above & 0xFFFFF000) | 1))
        await lut_stream(env, index, segment, 4, max_bytes)
        side.inject(segment_read(env, index, segment, tag))
        side.inject(lut_host_write(env, index, segment, high=above >> 32))
        side.inject(segment_read(env, index, segment, tag + 1))
        await lut_stream(env, index, segment, 6, max_bytes)
        tag += 2
        await env.quiesce()
        await bar0_read(env, index, LUT_OFFSET + 8 * segment)
        await bar0_read(env, index, LUT_OFFSET + 8 * segment + 4)

        # One aligned QW from the host
        env.log.info("side %s: host rewrites entry %d by a QW to %#x", name, segment, below)
        await lut_stream(env, index, segment, 4, max_bytes)
        side.inject(lut_host_write(env, index, segment, low=(below & 0xFFFFF000) | 1, high=below >> 32))
        side.inject(segment_read(env, index, segment, tag))
        await lut_stream(env, index, segment, 6, max_bytes)
        tag += 1
        await env.quiesce()
        await bar0_read(env, index, LUT_OFFSET + 8 * segment + 4)

        # APB rewrites in the middle of a stream, which may land on either side of any TLP near them
        for number, (apb, target) in enumerate(((env.a.apb, above + 0x4000), (env.b.apb, original))):
            env.log.info("side %s: APB %s rewrites entry %d to %#x during a stream", name, "ab"[number], segment,
                         target)
            side.rx.idle_prob = 0.5
            stream = cocotb.start_soon(lut_stream(env, index, segment, 40, max_bytes, gap=6))
            await env.cycles(90 + 20 * number)
            await apb.write(APB_BAR0[index] + LUT_OFFSET + 8 * segment, (target & 0xFFFFF000) | 1)
            await apb.write(APB_BAR0[index] + LUT_OFFSET + 8 * segment + 4, target >> 32)
            await stream
            await env.quiesce()
            side.rx.idle_prob = 0.0
            await bar0_read(env, index, LUT_OFFSET + 8 * segment)
            side.inject(segment_read(env, index, segment, tag))
            tag += 1
            await lut_stream(env, index, segment, 2, max_bytes)
            await env.quiesce()
        for label in ("old", "new"):
            env.log.info("racing TLPs that used the %s entry so far: %d", label,
                         env.cover["racing lookup-table TLP used the %s entry" % label])
    env.check(not board.posted[0] and not board.posted[1], "writes left in the scoreboard")
    await finish(env)
