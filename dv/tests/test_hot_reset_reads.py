# Requester reset with reads in flight

import cocotb

from tb import tlp as T
from tb.bringup import finish, ALLOWED_RIDS, BAR2_BASE
from tb.contain import occupancy, relink
from tb.env import Env
from test_read_cases import (Read, check_all_tags_free, check_read, expected_pieces, read_setup, CPL_TIMEOUT_US,
                             QUARANTINE_US)

MPS = 256
MRRS = 256
CYCLES_PER_US = 400
A2B = 0
# Offset and length in DW of each read: four, three and three sub-requests at an MRRS of 256 bytes
READ_SHAPES = ((0x000, 256), (0x040, 192), (0x020, 150))
READ_SPACING = 0x800
TRIAL_SPACING = 0x2000
WRITES = 2
WRITE_BYTES = 64
RELEASE_CYCLES = 50
ANSWER_CYCLES = 100
SETTLE_CYCLES = 400
# Cycles from the link-down call to the fall of init_valid, which is low from the second cycle of down
FALL_CYCLES = 8
# A hot reset followed by a link-down stays down as long as in the soak
HOT_DOWN_CYCLES = 2048
KIND_NAMES = {"pulse": "hot reset pulse", "hot": "hot reset pulse and link-down", "link-down": "shortest link-down"}
# The sweep over the answer starts this many cycles before its first beat leaves on a
EARLY_CYCLES = 24
LATE_CYCLES = 3
# A correct tracker frees every tag within the timeout, its slack, two quarantine periods and a sweep round
TAG_RETURN_CYCLES = (CPL_TIMEOUT_US + 2 + 2 * QUARANTINE_US) * CYCLES_PER_US + 512


class Bench:
    """Bridge with a scripted completer behind b, reads from a and a record of a's port events."""

    def __init__(self, env, tags, peer, requester):
        self.env = env
        self.tags = tags
        self.peer = peer
        self.requester = requester
        self.actions = {}
        self.watches = []
        self.pulses = []
        self.link_low = []
        self.trials = 0
        self.leaks = []
        env.hooks.append(self.tick)

    def tick(self, cycle):
        dut = self.env.dut
        if int(dut.hot_reset_a.value):
            self.pulses.append(cycle)
        if not int(dut.link_up_a.value):
            self.link_low.append(cycle)
        for condition, action in list(self.watches):
            if condition():
                self.watches.remove((condition, action))
                action(cycle)
        for action in self.actions.pop(cycle, []):
            action()

    def at(self, cycle, action):
        """Run action after the sample of cycle, so that what it drives is seen from the next cycle."""
        if cycle < self.env.cycle:
            self.env.fail("action for cycle %d scheduled in cycle %d" % (cycle, self.env.cycle))
        self.actions.setdefault(cycle, []).append(action)

    def when(self, condition, action):
        """Call action(cycle) after the sample of the first cycle in which condition holds."""
        self.watches.append((condition, action))


def hold_posted(side):
    side.tx.mode[0] = "starve"
    side.tx.release(0)
    side.tx.limit[0] = side.tx.consumed[0]


def release_posted(side):
    side.tx.limit[0] = (side.tx.consumed[0] + side.tx_fc_init[0]) % 256
    side.tx.mode[0] = "free"


def sub_count(read):
    subs, _ = read.plan(MRRS, MPS)
    return len(subs)


def go_down(bench, kind):
    """Hot reset pulse or link-down of a, called so that a is down two cycles later."""
    env = bench.env
    if kind == "link-down":
        env.a.link_down()
        return
    env.a.hot_reset()
    if kind == "hot":
        bench.at(env.cycle + 1, env.a.link_down)


async def start_burst(bench, number):
    """Reads of every shape from a, then posted writes behind them, with b's posted credits held."""
    env = bench.env
    base = 0x10_0000 + number * TRIAL_SPACING
    reads = [Read(env, bench.tags, 4, base + READ_SPACING * index + offset, length)
             for index, (offset, length) in enumerate(READ_SHAPES)]
    hold_posted(env.b)
    for read in reads:
        env.a.inject(read.raw)
    writes = []
    for index in range(WRITES):
        data = bytes((number + index + byte) & 0xFF for byte in range(WRITE_BYTES))
        address = BAR2_BASE[0] + 0x4_0000 + (number * WRITES + index) * WRITE_BYTES
        writes.append(env.a.inject(T.mem_write(address, data, rid=ALLOWED_RIDS[1])))
    return reads, writes


def subs_of(peer, reads):
    return [raw for read in reads for raw in peer.for_read(read)]


async def calibrate(bench):
    """One burst with no down event: when sub-requests leave on b and when the answer leaves on a."""
    env = bench.env
    peer = bench.peer
    reads, writes = await start_burst(bench, 0)
    total = sum(sub_count(read) for read in reads)
    await env.wait_for(lambda: len(subs_of(peer, reads)) == total, 2000, "every sub-request on b")
    burst_end = max(raw.done_cycle for raw in [read.raw for read in reads] + writes)

    # Time the third sub-request of each read against the end of the burst
    third = max(peer.for_read(read)[2].first_beat_cycle for read in reads)
    answer_at = env.cycle + 2
    bench.at(answer_at, peer.answer_all)
    await env.wait_for(lambda: all(bench.requester.of(read) for read in reads), 2000, "the first answer on a")
    first_answer = min(cpl.first_beat_cycle for read in reads for cpl in bench.requester.of(read))
    release_posted(env.b)
    await env.quiesce()
    for read in reads:
        check_read(env, bench.requester, read, expected_pieces(env, read, MRRS, MPS))
    issue_span = third - burst_end
    answer_span = first_answer - answer_at
    env.log.info("calibration: third sub-requests leave b %d cycles after the burst ends, the answer leaves a %d "
                 "cycles after it enters b", issue_span, answer_span)
    return issue_span, answer_span


async def trial(bench, kind, phase, delay, answer=True):
    """One burst with a down event of a, delay cycles after the burst ended or after b started to answer."""
    env = bench.env
    peer = bench.peer
    bench.trials += 1
    number = bench.trials
    reads, writes = await start_burst(bench, number)
    burst = [read.raw for read in reads] + writes
    total = sum(sub_count(read) for read in reads)
    env.log.info("trial %d: %s of a, %d cycles after %s", number, KIND_NAMES[kind], delay,
                 "the burst ends" if phase == "issue" else "b starts to answer")

    # Place the down event
    planned = []

    def place(cycle):
        planned.append(cycle + delay)
        bench.at(cycle + delay - 2, lambda: go_down(bench, kind))
    if phase == "issue":
        bench.when(lambda: all(raw.done_cycle is not None for raw in burst), place)
    else:
        await env.wait_for(lambda: len(subs_of(peer, reads)) == total, 2000, "every sub-request on b")
        bench.at(env.cycle, peer.answer_all)
        place(env.cycle)
    await env.wait_for(lambda: planned and env.cycle > planned[0], 2000, "the down event")
    down = planned[0]
    if kind == "link-down":
        seen_down = min(cycle for cycle in bench.link_low if cycle >= down - 1)
    else:
        seen_down = bench.pulses[-1] + 1
    env.check(seen_down == down, "trial %d: a went down in cycle %d, planned %d" % (number, seen_down, down))

    # Answer what left on b and let the held writes go
    bench.at(down + RELEASE_CYCLES, lambda: release_posted(env.b))
    if phase == "issue" and answer:
        bench.at(down + ANSWER_CYCLES, peer.answer_all)
    if not answer:
        await env.cycles((CPL_TIMEOUT_US + 3) * CYCLES_PER_US)
    if kind == "pulse":
        new_link = down + 1
        await env.cycles(ANSWER_CYCLES + SETTLE_CYCLES)
    else:
        if kind == "hot":
            await env.cycles(HOT_DOWN_CYCLES)
        elif answer:
            await wait_init_fall(env)
        await relink(env, 0, mps=MPS)
        new_link = env.a.link_up_cycle
        await env.cycles(SETTLE_CYCLES)

    # No read of the old link is answered on the new link
    for read in reads:
        late = [cpl for cpl in bench.requester.of(read) if cpl.first_beat_cycle >= new_link]
        env.check(not late, "trial %d: %r of the old link was answered on the new link (from cycle %d) by %s" % (
            number, read, new_link, ", ".join("%r in cycle %d" % (cpl, cpl.first_beat_cycle) for cpl in late)))

    # Writes received before the down event reach b
    for raw in writes:
        if raw.done_cycle < down:
            env.check(getattr(raw, "egress_first_beat", None) is not None,
                      "trial %d: %r ended on a in cycle %d, before a went down in cycle %d, and never left on b" % (
                          number, raw, raw.done_cycle, down))
    env.log.info("trial %d: %d of %d sub-requests left on b, %d writes received before the down event", number,
                 len(subs_of(peer, reads)), total, sum(raw.done_cycle < down for raw in writes))

    # Every tag is back once the orphans are answered
    if answer:
        seen = await occupancy(env, A2B)
        if seen.tags_busy:
            env.log.info("trial %d: A2B occupancy %r after every sub-request was answered", number, seen)
            await env.cycles(TAG_RETURN_CYCLES)
            seen = await occupancy(env, A2B)
            if seen.tags_busy:
                bench.leaks.append((number, delay, seen.tags_busy))
            env.check(not seen.tags_busy, "trial %d: %s of a %d cycles after %s leaves %d A2B tags in use (%r) "
                      "past any timeout and quarantine" % (number, kind, delay, phase, seen.tags_busy, seen))
    if kind == "pulse":
        env.a.link_down()
        await wait_init_fall(env)
        await relink(env, 0, mps=MPS)


async def wait_init_fall(env):
    """Skip the first cycle of down, in which init_valid still shows the advertisement of the old link."""
    fell = []

    # Watch the ports, because init_valid can be low for only two cycles
    def watch(cycle):
        if not int(env.a.link_sig.value) and not int(env.a.init_valid_sig.value):
            fell.append(cycle)
    env.hooks.append(watch)
    await env.wait_for(lambda: fell, FALL_CYCLES, "m_rxfc_a_init_valid to fall")
    env.hooks.remove(watch)


async def sweep(dut, kind, phase):
    env = Env(dut, watchdog=3000000)
    tags, peer, requester = await read_setup(env, mps=MPS, mrrs=MRRS, peer_mps=MPS, auto=False)
    bench = Bench(env, tags, peer, requester)
    issue_span, answer_span = await calibrate(bench)
    if phase == "issue":
        delays = range(2, issue_span + 3)
    else:
        delays = range(max(2, answer_span - EARLY_CYCLES), answer_span + LATE_CYCLES + 1)
    env.log.info("%s of a at %d offsets from %d to %d cycles", kind, len(delays), delays[0], delays[-1])
    for delay in delays:
        await trial(bench, kind, phase, delay)

    # One burst whose sub-requests b never answers, so its tags time out
    await trial(bench, kind, "issue", delays[len(delays) // 2], answer=False)
    peer.waiting = []

    # After the last quarantine every tag can be held at once
    await env.cycles(TAG_RETURN_CYCLES)
    seen = await occupancy(env, A2B)
    env.log.info("A2B occupancy after the last quarantine: %r", seen)
    env.check(not seen.tags_busy, "%d A2B tags still in use after the last quarantine (%r)" % (seen.tags_busy, seen))
    requester.seen.clear()
    await check_all_tags_free(env, tags, peer, requester)
    await finish(env)


@cocotb.test()
async def test_pulse_across_sub_requests(dut):
    """Hot reset pulse of a at every cycle across the issue of the second and third sub-requests of its reads."""
    await sweep(dut, "pulse", "issue")


@cocotb.test()
async def test_pulse_across_answer(dut):
    """Hot reset pulse of a at every cycle across the start of the answer toward a."""
    await sweep(dut, "pulse", "answer")


@cocotb.test()
async def test_link_down_across_sub_requests(dut):
    """Shortest link-down of a at every cycle across the issue of the second and third sub-requests."""
    await sweep(dut, "link-down", "issue")


@cocotb.test()
async def test_link_down_across_answer(dut):
    """Shortest link-down of a at every cycle across the start of the answer toward a."""
    await sweep(dut, "link-down", "answer")


@cocotb.test()
async def test_hot_reset_across_sub_requests(dut):
    """Hot reset pulse of a with its link then held down, at every cycle across the issue of the sub-requests."""
    await sweep(dut, "hot", "issue")


@cocotb.test()
async def test_hot_reset_across_answer(dut):
    """Hot reset pulse of a with its link then held down, at every cycle across the start of the answer."""
    await sweep(dut, "hot", "answer")
