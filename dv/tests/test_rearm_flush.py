# Re-arm after a short peer down with reads outstanding

import random

import cocotb
from cocotb.triggers import Event

from tb import tlp as T
from tb.bringup import finish, ALLOWED_RIDS, BAR2_BASE, XLAT2
from tb.contain import (Answers, check_completion_set, check_idle_occupancy, occupancy, program_timeouts,
                        CMD_BUS_MASTER, CMD_MEMORY)
from tb.env import Env
from tb.peer import HeldPeer, Responder
from tb.rawhost import raw_bring_up
from tb.readmodel import byte_range, sub_requests, MAX_BYTE_COUNT
from test_peer_return import LinkMonitor, at_cycle

A, B = 0, 1
A2B = 0
A_MPS = 256
# Function b comes back from every down with its reset Max Payload Size
B_MPS = 128
CMD_USABLE = CMD_MEMORY | CMD_BUS_MASTER
COMMAND = 0x04
TAGS = 256
FLUSH_BOUND_CYCLES = 2048
REARM_BOUND_CYCLES = 256
# Reads from a answered with all ones instead of completer abort (CPL_MODE bit 0)
MODE_ALL_ONES_A2B = 1
# Reads use the lower half of a's BAR2 window, one 4 KiB page each, and the write streams the upper half
PAGE = 0x1000
READ_PAGES = 0x80
STREAM_BASE = 0x80000
STREAM_SPAN = 0x8000
STREAM_REGIONS = 16
STREAM_GAP = 2
STREAM_WRITES = 300
WRITE_BYTES = 64
READ_SIZES = (4096, 1024, 300, 130, 64, 4, 1, 0)
# Host tags start above the root complex model's own, and requester 0000h belongs to the raw hosts
REQUESTERS = ALLOWED_RIDS[:3]
FIRST_TAG = 0x40
STEADY_CYCLES = 200
MIN_LINK_WAIT = 2
SETTLE_CYCLES = 40
FRESH_READS = 2


class ReadIds:
    """Requester ID and tag pairs for raw reads from a, never used twice in a test."""

    def __init__(self, env):
        self.env = env
        self.pairs = [(rid, tag) for rid in REQUESTERS for tag in range(FIRST_TAG, 0x100)]
        self.used = 0
        self.page = 0

    def read(self, offset, size):
        if self.used == len(self.pairs):
            self.env.fail("stimulus: every requester ID and tag pair of the test is used")
        rid, tag = self.pairs[self.used]
        self.used += 1
        raw = T.mem_read(BAR2_BASE[A] + offset, max(size, 1), rid=rid, tag=tag)

        # Clear both byte enables of a zero-length read
        if not size:
            raw.dws[1] &= ~0xFF
        raw.egress = XLAT2[A] + offset
        return raw

    def next_page(self):
        page = self.page
        self.page = (self.page + 1) % READ_PAGES
        return page * PAGE

    def shapes(self, generator, count, sizes=None):
        """Reads at assorted byte offsets, each in its own page, of the given sizes or of sizes drawn at random."""
        sizes = sizes or [generator.choice(READ_SIZES) for _ in range(count)]
        result = []
        for size in sizes:
            inner = generator.randrange(0, 0x80)
            result.append((self.next_page() + inner, min(size, PAGE - inner)))
        return result


def egress_span(raw):
    """Byte range of a read's sub-requests on b's link."""
    low = raw.egress & ~3
    return low, low + 4 * (T.parse(raw.dws)["length"] or 1024)


def sub_request_count(raw, mrrs):
    fields = T.parse(raw.dws)
    return len(sub_requests(raw.egress, fields["length"], fields["first_be"], fields["last_be"], mrrs))


class Pins:
    """Cycles in which link_up_b is low and in which hot_reset_b is high, as driven."""

    def __init__(self, env, side):
        self.side = side
        self.low = []
        self.pulses = []
        env.hooks.append(self.tick)

    def tick(self, cycle):
        if not int(self.side.link_sig.value):
            self.low.append(cycle)
        if int(self.side.hot_reset_sig.value):
            self.pulses.append(cycle)

    def first_down(self, since):
        """First cycle of down from since on: the first cycle with link_up low, or the cycle after a pulse."""
        found = [cycle for cycle in self.low if cycle >= since] + [cycle + 1 for cycle in self.pulses if cycle >= since]
        return min(found) if found else None


class ReadStarts:
    """Memory read requests taken on a transmit port, read at the pins, with the link_up level of their cycle.

    The shim ignores the beats of a side that it counts as down, so the port is read directly.
    """

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.starts = []
        env.hooks.append(self.tick)

    def tick(self, cycle):
        if self.env.in_reset:
            return
        signals = self.side.tx_sig
        if not int(signals["valid"].value) or not int(signals["ready"].value):
            return
        sop = signals["sop"].value.to_unsigned()
        if not sop:
            return
        data = signals["data"].value.to_unsigned()
        link = int(self.side.link_sig.value)
        for half in range(2):
            if not sop >> half & 1:
                continue
            dws = [(data >> (512 * half + 32 * k)) & 0xFFFFFFFF for k in range(4)]
            fmt, typ = dws[0] >> 29 & 7, dws[0] >> 24 & 0x1F
            if typ != T.TYPE_MEM or fmt & 2:
                continue
            address = (dws[2] << 32 | dws[3]) if fmt & 1 else dws[2]
            self.starts.append((cycle, address & ~3, link))

    def within(self, raw, since=0):
        low, high = egress_span(raw)
        return [(cycle, address, link) for cycle, address, link in self.starts
                if cycle >= since and low <= address < high]

    def after_down(self, raw, down):
        """Starts of a read's sub-requests on the next link: after the first cycle of down, or in it with link_up
        high (the cycle after a pulse). A start in a first cycle with link_up low is dropped by the link layer."""
        return [(cycle, address) for cycle, address, link in self.within(raw, down) if cycle > down or link]


class EgressWrites:
    """Memory writes rebuilt from b's transmit port, in order."""

    def __init__(self, side):
        self.writes = []
        original = side.tx.on_tlp

        def hook(raw):
            if raw.type == T.TYPE_MEM and raw.has_data and not raw.nullify:
                self.writes.append(raw)
            original(raw)
        side.tx.on_tlp = hook


def rejoin_after_pulse(env, side, on_rejoin=None):
    """Let a side carry traffic again after a hot reset pulse with link_up held high.

    The bridge counts its advertisement as taken in the first cycle in which init_valid is high again after the
    pulse, so the partner takes it there, as its data link layer would. on_rejoin(cycle) runs in that cycle.
    Return a dict whose "done" event is set then, with the cycle under "cycle".
    """
    state = {"pulse": None, "cycle": None, "done": Event()}

    def hook(cycle):
        if state["pulse"] is None:
            if int(side.hot_reset_sig.value):
                state["pulse"] = cycle
            return
        if cycle < state["pulse"] + 2 or not int(side.init_valid_sig.value):
            return
        env.hooks.remove(hook)
        values = side.sample_init()
        side.init_values = list(values)
        side.init_cycle = cycle
        side.rx.reset_credits(values)
        side.returned = [0] * 4
        side.rc_debt = [0] * 4
        side.down_noted = False
        side.down_at = None
        state["cycle"] = cycle
        env.log.info("side %s takes the advertisement %s in cycle %d, %d cycles after the pulse", side.name,
                     values[:4], cycle, cycle - state["pulse"])
        if on_rejoin is not None:
            on_rejoin(cycle)
        state["done"].set()
    env.hooks.append(hook)
    return state


async def wait_rejoin(env, state, what):
    await env.wait_for(lambda: state["done"].is_set(), 4000, "%s: init_valid of b high again after the pulse" % what)


def check_failed_answer(env, raw, completions, all_ones, what):
    """A read none of whose sub-requests was answered: one completer abort, or all ones throughout."""
    check_completion_set(env, raw, completions, what)
    fields = T.parse(raw.dws)
    first_byte, byte_count = byte_range(raw.egress, fields["length"], fields["first_be"], fields["last_be"])
    if all_ones:
        bad = [cpl for cpl in completions
               if T.parse(cpl.dws)["status"] != T.CPL_SC or any(value != 0xFFFFFFFF for value in cpl.payload())]
        env.check(not bad, "%s: %r got %d completions without all-ones data, the first %r" % (
            what, raw, len(bad), bad[0] if bad else None))
        return
    got = [(T.parse(cpl.dws)["status"], T.parse(cpl.dws)["byte_count"], T.parse(cpl.dws)["lower_address"],
            cpl.has_data) for cpl in completions]
    want = [(T.CPL_CA, byte_count % MAX_BYTE_COUNT, first_byte & 0x7F, False)]
    env.check(got == want, "%s: %r answered with (status, Byte Count, Lower Address, data) %s, expected %s" % (
        what, raw, got, want))


def check_data_answer(env, raw, completions, what):
    check_completion_set(env, raw, completions, what)
    statuses = [T.parse(cpl.dws)["status"] for cpl in completions]
    env.check(all(status == T.CPL_SC for status in statuses), "%s: %r of the new link answered with status %s" % (
        what, raw, statuses))


async def wait_steady(env, peer, what):
    """Wait until no sub-request has left on b for STEADY_CYCLES cycles."""
    count = -1
    for _ in range(40):
        if len(peer.seen) == count:
            return count
        count = len(peer.seen)
        await env.cycles(STEADY_CYCLES)
    env.fail("%s: sub-requests still leaving on b after %d cycles" % (what, 40 * STEADY_CYCLES))


class WriteStream:
    """64-byte writes from a toward b, one every STREAM_GAP cycles, until one of them shows on b from cycle since.

    since may be set after the stream has started; until then the stream does not stop.
    """

    def __init__(self, env, egress, region, what, since=None):
        self.env = env
        self.egress = egress
        self.what = what
        self.since = since
        self.base = STREAM_BASE + STREAM_SPAN * (region % STREAM_REGIONS)
        self.low, self.high = XLAT2[A] + self.base, XLAT2[A] + self.base + STREAM_SPAN
        self.start = len(egress.writes)
        self.payload = bytes((region + byte) & 0xFF for byte in range(WRITE_BYTES))
        self.sent = []

    def first(self):
        if self.since is None:
            return None
        for raw in self.egress.writes[self.start:]:
            if raw.first_beat_cycle >= self.since and self.low <= T.parse(raw.dws)["address"] < self.high:
                return raw
        return None

    async def run(self):
        for k in range(STREAM_WRITES):
            if self.first() is not None:
                return
            self.sent.append(self.env.a.inject(T.mem_write(BAR2_BASE[A] + self.base + WRITE_BYTES * k,
                                                           self.payload, rid=REQUESTERS[0])))
            await self.env.cycles(STREAM_GAP)

    async def result(self):
        """The first write that showed on b from since, or None when none of STREAM_WRITES did."""
        env = self.env
        await env.wait_for(lambda: self.first() is not None or (
            len(self.sent) == STREAM_WRITES and all(raw.done_cycle is not None for raw in self.sent)),
            STREAM_WRITES * STREAM_GAP + 2000, "%s: the write stream" % self.what)
        await env.cycles(SETTLE_CYCLES)
        env.log.info("%s: %d writes of the stream sent from a", self.what, len(self.sent))
        return self.first()


async def stream_writes(env, egress, region, since, what):
    stream = WriteStream(env, egress, region, what, since)
    cocotb.start_soon(stream.run())
    return await stream.result()


def report_rearm(env, what, command, write, down, reference, failures):
    """Log the re-arm figure and note it when it misses the target, counted from reference."""
    if write is None:
        failures.append("%s: no write of the stream reached b (Command write ended in cycle %d)" % (
            what, command.done_cycle))
        return
    figure = write.first_beat_cycle - command.done_cycle
    env.log.info("MEASURED %s: down in cycle %d, Command write (0006h) ended in cycle %d, first forwarded write "
                 "left on b in cycle %d: %d cycles after the Command write, %d after the down (target %d after "
                 "Bus Master Enable and step 2)", what, down, command.done_cycle, write.first_beat_cycle, figure,
                 write.first_beat_cycle - down, REARM_BOUND_CYCLES)
    if write.first_beat_cycle - reference > REARM_BOUND_CYCLES:
        failures.append("%s: first forwarded write left on b in cycle %d, %d cycles after cycle %d, in which Bus "
                        "Master Enable was set and step 2 had certainly finished (target %d)" % (
                            what, write.first_beat_cycle, write.first_beat_cycle - reference, reference,
                            REARM_BOUND_CYCLES))


async def link_down_up(env, side, wait):
    """Drop link_up and raise it again once the partner has taken the next advertisement.

    The partner may take it from the second cycle of down on, so it starts to look wait cycles after the call, never
    fewer than MIN_LINK_WAIT.
    """
    side.link_down()
    await env.cycles(max(MIN_LINK_WAIT, wait))

    # Wait for two samples with link_up low, because the shim keeps init_valid of the last down until then
    await env.wait_for(lambda: side.low_run > 1, 8, "two cycles of down on side %s" % side.name)
    await side.link_up()


class Bench:
    """Both sides up by raw writes, with the port records the re-arm checks use."""

    def __init__(self, env, hosts):
        self.env = env
        self.hosts = hosts
        self.ids = ReadIds(env)
        self.answers = Answers(env, env.a)
        self.pins = Pins(env, env.b)
        self.starts = ReadStarts(env, env.b)
        self.egress = EgressWrites(env.b)
        self.monitor = LinkMonitor(env)
        self.failures = []
        self.region = 0

    def next_region(self):
        self.region += 1
        return self.region

    async def take_down(self, kind, length=1):
        """Link-down of b and link up, looked for length cycles on, or a hot reset pulse with link_up held high.

        Return the first cycle of down, read at the pins, and for a pulse the state of its rejoin.
        """
        env = self.env
        call = env.cycle
        if kind == "pulse":
            rejoin = rejoin_after_pulse(env, env.b)
            env.b.hot_reset()
            await env.cycles(2)
            return self.pins.first_down(call), rejoin
        await link_down_up(env, env.b, length)
        return self.pins.first_down(call), None

    def check_no_stale(self, reads, down, what):
        for raw in reads:
            late = self.starts.after_down(raw, down)
            self.env.check(not late, "%s: %d sub-requests of %r, sent on the old link, left on b after the down in "
                           "cycle %d: %s" % (what, len(late), raw, down,
                                             ", ".join("%#x in cycle %d" % (address, cycle)
                                                       for cycle, address in late[:8])))

    async def fresh_reads(self, generator, what):
        """Reads of the new link are forwarded and answered with data."""
        env = self.env
        responder = Responder(env, env.b, delay=(10, 60), mps=B_MPS)
        fresh = [env.a.inject(self.ids.read(offset, size))
                 for offset, size in self.ids.shapes(generator, FRESH_READS)]
        await env.quiesce(max_cycles=20000)
        for raw in fresh:
            check_data_answer(env, raw, self.answers.of(raw), what)
        responder.stop()
        return fresh


async def start(dut, infinite=False):
    """Both sides up, a at MPS 256 and b at its reset MPS of 128.

    With infinite, b's data link layer offers infinite transmit credits of every type, because a hot reset pulse
    with link_up held high does not say whether the transmit credit count starts again.
    """
    env = Env(dut, watchdog=400000)
    if infinite:
        env.b.tx_fc_inf = (True,) * 6
    hosts = await raw_bring_up(env, mps=(A_MPS, B_MPS))
    return env, Bench(env, hosts)


# Reads outstanding when b goes down, Bus Master Enable once they are answered

FEW_READS = 6
MANY_READS = 40
# The many reads start with this many of 4 KiB, so that at an MRRS of 128 their sub-requests outrun the tags
MANY_LONG_READS = 6
FLUSH_TRIALS = ((FEW_READS, 512, False, 2), (MANY_READS, 128, True, 4), (FEW_READS, 256, True, 5),
                (MANY_READS, 256, False, 6))


async def flush_trial(bench, number, kind, count, mrrs, all_ones, length):
    env = bench.env
    hosts = bench.hosts
    generator = random.Random(env.seed * 7000 + number)
    mode = "all-ones" if all_ones else "completer-abort"
    what = "trial %d (%s of b%s, %d reads, MRRS %d, %s mode)" % (
        number, kind, ", relink looked for %d cycles on" % length if kind == "link-down" else "", count, mrrs, mode)
    env.log.info("%s: start", what)
    await program_timeouts(env, mode=MODE_ALL_ONES_A2B if all_ones else 0)
    await hosts[B].set_device_control(mps=B_MPS, mrrs=mrrs)

    # Reads from a toward b, whose host holds every sub-request
    peer = HeldPeer(env, env.b, mps=B_MPS)
    if count == MANY_READS:
        shapes = bench.ids.shapes(generator, MANY_LONG_READS, sizes=(4096,) * MANY_LONG_READS)
        shapes += bench.ids.shapes(generator, count - MANY_LONG_READS)
    else:
        shapes = bench.ids.shapes(generator, count)
    reads = [env.a.inject(bench.ids.read(offset, size)) for offset, size in shapes]
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in reads), 4000, "%s: the reads" % what)
    sent = await wait_steady(env, peer, what)
    seen = await occupancy(env, A2B)
    planned = sum(sub_request_count(raw, mrrs) for raw in reads)
    env.log.info("%s: %d of %d sub-requests outstanding on b, A2B occupancy %r", what, sent, planned, seen)
    env.check(sent > 0, "stimulus: %s: no sub-request left on b" % what)
    # A read reserves all its tags at once, so the reads that do not fit wait in the read queue
    if planned > TAGS:
        env.check(seen.reads_waiting > 0, "stimulus: %s: %d sub-requests planned but no read waits for tags (%r)" % (
            what, planned, seen))

    # Take b down and wait for every answer on a
    down, rejoin = await bench.take_down(kind, length)
    peer.stop()
    await env.wait_for(lambda: all(bench.answers.complete(raw) for raw in reads),
                       max(1, down + FLUSH_BOUND_CYCLES + SETTLE_CYCLES - env.cycle), "%s: the answers on a" % what)
    if rejoin is not None:
        await wait_rejoin(env, rejoin, what)
    last = max(cpl.done_cycle for raw in reads for cpl in bench.answers.of(raw))
    first = min(cpl.first_beat_cycle for raw in reads for cpl in bench.answers.of(raw))
    env.log.info("%s: link_up_b low for %d cycles", what, len([cycle for cycle in bench.pins.low if cycle >= down]))
    env.log.info("MEASURED %s: b down from cycle %d, up again in cycle %s; answers on a from cycle %d (%d after the "
                 "down) to cycle %d (%d after the down, target %d)", what, down,
                 rejoin["cycle"] if rejoin else env.b.link_up_cycle, first, first - down, last, last - down,
                 FLUSH_BOUND_CYCLES)
    env.check(last - down <= FLUSH_BOUND_CYCLES, "%s: last answer on a ended %d cycles after the down, target %d" % (
        what, last - down, FLUSH_BOUND_CYCLES))
    for raw in reads:
        check_failed_answer(env, raw, bench.answers.of(raw), all_ones, what)

    # Every tag is free and none is in quarantine
    await env.cycles(SETTLE_CYCLES)
    seen = await occupancy(env, A2B)
    env.check((seen.tags_busy, seen.tags_quarantined, seen.reads_waiting) == (0, 0, 0),
              "%s: A2B occupancy %r once every read was answered, expected no tag in use or in quarantine" % (
                  what, seen))

    # Bus Master Enable, with writes from a behind it
    command = hosts[B].config_write(COMMAND, CMD_USABLE)
    write = await stream_writes(env, bench.egress, bench.next_region(), down, what)
    await env.quiesce(max_cycles=20000)
    report_rearm(env, what, command, write, down, command.done_cycle, bench.failures)

    # Reads of the new link flow, and nothing of the old link left on it
    await bench.fresh_reads(generator, what)
    bench.check_no_stale(reads, down, what)
    await check_idle_occupancy(env, what="after " + what)


async def flush_sweep(dut, kind):
    env, bench = await start(dut, infinite=kind == "pulse")
    for number, (count, mrrs, all_ones, length) in enumerate(FLUSH_TRIALS):
        await flush_trial(bench, number, kind, count, mrrs, all_ones, length)
    env.check(not bench.failures, "; ".join(bench.failures))
    bench.monitor.stop()
    await finish(env)


@cocotb.test()
async def test_rearm_after_flush_link_down(dut):
    """Few and many reads toward b when its link drops briefly: answered within 2,048 cycles, none leaves on the
    next link, and writes flow within 256 cycles of Bus Master Enable."""
    await flush_sweep(dut, "link-down")


@cocotb.test()
async def test_rearm_after_flush_pulse(dut):
    """As the link-down case, with a single hot_reset_b pulse while link_up_b stays high."""
    await flush_sweep(dut, "pulse")


# A long read still being cut when b goes down, Bus Master Enable at once

CUT_MRRS = 128
CUT_BYTES = 4096
CUT_OFFSETS = 12
CUT_KINDS = ("pulse", "link-down")


async def calibrate_cut(bench):
    """One long read without a down: the cycles after its last ingress beat in which its sub-requests start."""
    env = bench.env
    await bench.hosts[B].set_device_control(mps=B_MPS, mrrs=CUT_MRRS)
    responder = Responder(env, env.b, delay=(10, 60), mps=B_MPS)
    raw = env.a.inject(bench.ids.read(bench.ids.next_page(), CUT_BYTES))
    await env.quiesce(max_cycles=20000)
    check_data_answer(env, raw, bench.answers.of(raw), "calibration")
    responder.stop()
    starts = [cycle - raw.done_cycle for cycle, _, _ in bench.starts.within(raw)]
    env.check(len(starts) == CUT_BYTES // CUT_MRRS, "calibration: %d sub-requests of %r left on b, expected %d" % (
        len(starts), raw, CUT_BYTES // CUT_MRRS))
    env.log.info("calibration: the %d sub-requests of a %d-byte read start %d to %d cycles after its last "
                 "ingress beat", len(starts), CUT_BYTES, min(starts), max(starts))
    return min(starts), max(starts)


def cut_offsets(first, last):
    """Cycles of down after the read's last ingress beat, from before its first sub-request to past its last."""
    picks = {first - 8, first - 4, first - 2, first - 1, first, first + 1, last, last + 1}
    step = max(1, (last - first) // (CUT_OFFSETS - len(picks) + 1))
    picks.update(range(first + step, last, step))
    return sorted(picks)


async def cut_trial(bench, number, kind, offset, all_ones):
    env = bench.env
    hosts = bench.hosts
    generator = random.Random(env.seed * 8000 + number)
    mode = "all-ones" if all_ones else "completer-abort"
    what = "trial %d (%s of b %d cycles after the read's last beat, %s mode)" % (number, kind, offset, mode)
    await program_timeouts(env, mode=MODE_ALL_ONES_A2B if all_ones else 0)
    await hosts[B].set_device_control(mps=B_MPS, mrrs=CUT_MRRS)

    # One long read toward b, whose host holds its sub-requests
    peer = HeldPeer(env, env.b, mps=B_MPS)
    raw = env.a.inject(bench.ids.read(bench.ids.next_page(), CUT_BYTES))
    await env.wait_for(lambda: raw.done_cycle is not None, 2000, "%s: the read" % what)

    # Place the down, and set Bus Master Enable in the first configuration write of the new link
    planned = raw.done_cycle + offset
    call = planned - (2 if kind == "pulse" else 1)
    env.check(call >= env.cycle, "stimulus: %s: down planned for cycle %d, now %d" % (what, planned, env.cycle))
    await at_cycle(env, call)
    region = bench.next_region()
    if kind == "pulse":
        commands = []
        rejoin = rejoin_after_pulse(env, env.b, lambda cycle: commands.append(
            hosts[B].config_write(COMMAND, CMD_USABLE)))
        env.b.hot_reset()
        await wait_rejoin(env, rejoin, what)
        command = commands[0]
        up = rejoin["cycle"]
    else:
        await link_down_up(env, env.b, MIN_LINK_WAIT)
        command = hosts[B].config_write(COMMAND, CMD_USABLE)
        up = env.b.link_up_cycle
    peer.stop()
    down = bench.pins.first_down(call)
    env.check(down == planned, "stimulus: %s: b went down in cycle %s, planned %d" % (what, down, planned))
    left = [cycle for cycle, _, _ in bench.starts.within(raw) if cycle < down]
    env.log.info("%s: b down from cycle %d, up in cycle %d, %d of %d sub-requests started before the down", what,
                 down, up, len(left), CUT_BYTES // CUT_MRRS)

    # Writes from a behind the Command write
    write = await stream_writes(env, bench.egress, region, down, what)
    await env.wait_for(lambda: bench.answers.complete(raw), max(1, down + FLUSH_BOUND_CYCLES - env.cycle),
                       "%s: the answer on a" % what)
    last = max(cpl.done_cycle for cpl in bench.answers.of(raw))
    env.log.info("%s: read answered on a from cycle %d to cycle %d (%d cycles after the down)", what,
                 min(cpl.first_beat_cycle for cpl in bench.answers.of(raw)), last, last - down)
    check_failed_answer(env, raw, bench.answers.of(raw), all_ones, what)

    # The later of the Command write and the answer bounds the end of step 2 from above
    reference = max(command.done_cycle, max(cpl.first_beat_cycle for cpl in bench.answers.of(raw)))
    report_rearm(env, what, command, write, down, reference, bench.failures)

    # Watch b past the flush bound, then read through it
    await env.cycles(max(0, down + FLUSH_BOUND_CYCLES - env.cycle))
    await env.quiesce(max_cycles=20000)
    bench.check_no_stale([raw], down, what)
    await bench.fresh_reads(generator, what)
    bench.check_no_stale([raw], down, what)
    await check_idle_occupancy(env, what="after " + what)


@cocotb.test()
async def test_rearm_mid_cut(dut):
    """A 4 KiB read cut at MRRS 128, with b down at offsets across its sub-requests (pulse or shortest link-down)
    and Bus Master Enable at once: none of it leaves on the next link, it fails on a, and traffic flows."""
    env, bench = await start(dut, infinite=True)
    first, last = await calibrate_cut(bench)
    offsets = cut_offsets(first, last)
    env.log.info("down offsets after the read's last ingress beat: %s", offsets)
    number = 0
    for offset in offsets:
        for kind in CUT_KINDS:
            await cut_trial(bench, number, kind, offset, all_ones=number % 3 == 1)
            number += 1
    env.check(not bench.failures, "; ".join(bench.failures))
    bench.monitor.stop()
    await finish(env)


# Nothing outstanding, Bus Master Enable in the first configuration write

FIRST_WRITE_KINDS = ("pulse", "hot reset", "link-down")


async def first_write_trial(bench, number, kind, early):
    """b goes down with nothing outstanding and its host sets Bus Master Enable in the first configuration write.

    With early, the write stream starts in the cycle after the down call, so that writes meet b down, up and not
    usable, and usable. Otherwise it starts with the Command write.
    """
    env = bench.env
    hosts = bench.hosts
    what = "trial %d (%s of b, writes from the %s)" % (number, kind, "down" if early else "Command write")
    await env.quiesce()
    stream = WriteStream(env, bench.egress, bench.next_region(), what)
    call = env.cycle

    # Down, and the Command write as the first request of the new link
    commands = []
    if kind == "pulse":
        rejoin = rejoin_after_pulse(env, env.b, lambda cycle: commands.append(
            hosts[B].config_write(COMMAND, CMD_USABLE)))
        env.b.hot_reset()
        if early:
            cocotb.start_soon(stream.run())
        await wait_rejoin(env, rejoin, what)
        up = rejoin["cycle"]
    else:
        if kind == "hot reset":
            env.b.hot_reset()
            await env.next_cycle()
        if early:
            cocotb.start_soon(stream.run())
        await link_down_up(env, env.b, MIN_LINK_WAIT)
        commands.append(hosts[B].config_write(COMMAND, CMD_USABLE))
        up = env.b.link_up_cycle
    command = commands[0]
    down = bench.pins.first_down(call)
    stream.since = down
    env.log.info("%s: b down from cycle %d, up in cycle %d (link_up low in %d cycles)", what, down, up,
                 len([cycle for cycle in bench.pins.low if cycle >= call]))
    if not early:
        cocotb.start_soon(stream.run())
    write = await stream.result()
    await env.quiesce(max_cycles=20000)
    report_rearm(env, what, command, write, down, command.done_cycle, bench.failures)
    if write is not None:
        env.log.info("MEASURED %s: link up in cycle %d, first forwarded write %d cycles after it", what, up,
                     write.first_beat_cycle - up)


@cocotb.test()
async def test_rearm_first_config_write(dut):
    """Nothing outstanding, a one-cycle hot reset (or a short link-down) of b, Bus Master Enable in the first
    configuration write: the first forwarded write leaves on b within 256 cycles of the Command write."""
    env, bench = await start(dut, infinite=True)
    number = 0
    for kind in FIRST_WRITE_KINDS:
        for early in (False, True):
            await first_write_trial(bench, number, kind, early)
            number += 1
    env.check(not bench.failures, "; ".join(bench.failures))
    bench.monitor.stop()
    await finish(env)
