# Abort walks across a short requester down

import cocotb
from cocotb.triggers import Event

from tb import tlp as T
from tb.bringup import bar0, finish, ALLOWED_RIDS, BAR2_BASE, XLAT2
from tb.contain import completion_set_done, counter_raw, occupancy, APB_OCC_TAGS
from tb.env import Env
from tb.model import swap32, EVT_CPL_UNEXP
from test_hot_reset_reads import Bench
from test_read_cases import Read, check_read, expected_pieces, read_setup, CPL_TIMEOUT_US, QUARANTINE_US

A2B = 0
CYCLES_PER_US = 400
# 64 reads of 512 bytes cut at an egress MRRS of 128 bytes hold all 256 tags
READS = 64
READ_DW = 128
SUBS = 4
MRRS = 128
MPS = 256
RESET_MPS = 128
NEW_READS = 32
WINDOW_BYTES = 1 << 20
TRIAL_BYTES = 0x10000
# Off the allow lists and above the root complex's tags, so no other request shares the pair
CONFIG_RID = 0x0300
CONFIG_TAGS = range(0x40, 0x100)
BUS = 1
CMD_MEMORY = 0x2
CMD_BUS_MASTER = 0x4
WIN_BAR2 = 0x2
SETTLE_CYCLES = 40
ANSWER_CYCLES = 4000
TAG_POLL_CYCLES = 3000
# Two sweep rounds, longer than the walks take in the calibration
WALK_CYCLES = 512
# Timeout, its slack and two quarantine periods, then a sweep round
TAG_RETURN_CYCLES = (CPL_TIMEOUT_US + 2 + 2 * QUARANTINE_US) * CYCLES_PER_US + 512
TIMEOUT_WAIT_CYCLES = (CPL_TIMEOUT_US + 3) * CYCLES_PER_US
CI_DELAYS = (2, 40, 80, 120, 160)
SWEEP_DELAYS = range(2, 224, 6)
TIMEOUT_DELAYS = (2, 60, 120)
# Trials of test_walk_sweep after aborts: three link-down lengths and the hot reset, in four states
SWEEP_TRIALS = len(SWEEP_DELAYS) * 4 * 4
# The hot resets with reserved tags come last, and the replayed one reads where the first timeout trial does
SWEEP_FIRST_HOT_RESERVED = SWEEP_TRIALS - len(SWEEP_DELAYS) + 1
REPLAY_ABORT = SWEEP_TRIALS + 1 - WINDOW_BYTES // TRIAL_BYTES
LATER_STATES = ("complete", "pending", "behind", "reserved")
# 61 reads of four sub-requests and one of twelve hold all tags, and twelve fit the egress queue toward b
SHORT_READS = 61
LONG_DW = 384
LONG_OFFSET = SHORT_READS * 4 * READ_DW
NPH = 2
HDR_MOD = 256


class Relink:
    """Raw configuration of function a after a down event, so that its reads flow again within cycles."""

    def __init__(self, env, requester):
        self.env = env
        self.requester = requester
        self.count = 0
        self.bar0_base = bar0(env, 0)

    def config_write(self, offset, value):
        tag = CONFIG_TAGS[self.count % len(CONFIG_TAGS)]
        self.count += 1
        raw = T.RawTlp([T.dw0(T.FMT_3DW_D, T.TYPE_CFG0, 1), (CONFIG_RID << 16) | (tag << 8) | 0xF,
                        (BUS << 24) | (offset & 0xFFC), swap32(value)])
        raw.key = (CONFIG_RID, tag)
        return self.env.a.inject(raw)

    def answered(self, raw):
        return bool(self.requester.seen.get(raw.key))

    async def restore(self):
        """Place BAR0 and BAR2, set Memory Space and Bus Master Enable, then open BAR2 from the host."""
        writes = [self.config_write(0x04, CMD_MEMORY | CMD_BUS_MASTER),
                  self.config_write(0x10, self.bar0_base),
                  self.config_write(0x18, BAR2_BASE[0] & 0xFFFFFFFF),
                  self.config_write(0x1C, BAR2_BASE[0] >> 32)]

        # Wait for the completions, because a window placed by a configuration write binds later TLPs only then
        await self.env.wait_for(lambda: all(self.answered(raw) for raw in writes), 1000,
                                "the configuration writes of side a to complete")
        self.env.a.inject(T.mem_write(self.bar0_base + 0x10, XLAT2[0].to_bytes(8, "little"), rid=ALLOWED_RIDS[0]))
        self.env.a.inject(T.mem_write(self.bar0_base + 0x04, WIN_BAR2.to_bytes(4, "little"), rid=ALLOWED_RIDS[0]))


class TagWatch:
    """Polls OCC_TAGS of A2B over APB b and keeps (cycle, busy tags)."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.running = False

    async def run(self):
        self.running = True
        while self.running:
            item = {"write": False, "addr": APB_OCC_TAGS + 0x10 * A2B, "data": 0, "strb": 0, "nocheck": True,
                    "event": Event(), "rdata": None, "slverr": None}
            self.env.b.apb.queue.append(item)
            await item["event"].wait()
            value = item["rdata"]
            self.samples.append((self.env.cycle, value & 0x1FF))

    def stop(self):
        self.running = False


def go_down(bench, kind):
    """Link-down, or hot reset pulse with the link dropped after it, called so that a is down two cycles later."""
    env = bench.env
    if kind == "link-down":
        env.a.link_down()
        return
    env.a.hot_reset()
    bench.at(env.cycle + 1, env.a.link_down)


async def hold_reads(bench, number, complete=True):
    """READS reads from a whose sub-requests b holds; every sub-request but the first completed if complete."""
    env, peer = bench.env, bench.peer
    peer.auto = False
    peer.requests = []
    peer.waiting = []
    base = (number * TRIAL_BYTES) % WINDOW_BYTES
    reads = [Read(env, bench.tags, 2, base + 4 * READ_DW * k, READ_DW) for k in range(READS)]
    for read in reads:
        env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == READS * SUBS, 6000, "every sub-request on b")
    firsts = []
    for read in reads:
        subs = peer.for_read(read)
        env.check(len(subs) == SUBS, "%r left in %d sub-requests, expected %d" % (read, len(subs), SUBS))
        firsts.append(subs[0])
        if not complete:
            continue
        for sub in subs[1:]:
            peer.waiting.remove(sub)
            peer.answer(sub)
    await env.wait_for(lambda: env.b.rx.idle(), 3000, "the completions of the later sub-requests taken on b")
    await env.cycles(SETTLE_CYCLES)
    seen = await occupancy(env, A2B)
    env.check(seen.tags_busy == READS * SUBS, "A2B holds %d tags with %d reads open, expected %d" % (
        seen.tags_busy, READS, READS * SUBS))
    return reads, firsts


def hold_nph(side, extra):
    """Let side's transmit port send only extra more non-posted requests."""
    side.tx.mode[NPH] = "starve"
    side.tx.release(NPH)
    side.tx.limit[NPH] = (side.tx.consumed[NPH] + extra) % HDR_MOD


def free_nph(side):
    side.tx.mode[NPH] = "free"
    side.tx.release(NPH)
    side.tx.limit[NPH] = (side.tx.consumed[NPH] + side.tx_fc_init[NPH]) % HDR_MOD


async def hold_reads_reserved(bench, number):
    """SHORT_READS reads whose sub-requests b holds, then one long read of which b lets only the first
    sub-request leave, so that its other tags stay reserved behind a held NPH credit."""
    env, peer = bench.env, bench.peer
    peer.auto = False
    peer.requests = []
    peer.waiting = []
    base = (number * TRIAL_BYTES) % WINDOW_BYTES
    reads = [Read(env, bench.tags, 2, base + 4 * READ_DW * k, READ_DW) for k in range(SHORT_READS)]
    for read in reads:
        env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == SHORT_READS * SUBS, 6000, "every sub-request on b")
    firsts = [peer.for_read(read)[0] for read in reads]

    # Only the first sub-request of the long read leaves
    hold_nph(env.b, 1)
    long_read = Read(env, bench.tags, 2, base + LONG_OFFSET, LONG_DW)
    env.a.inject(long_read.raw)
    await env.wait_for(lambda: peer.for_read(long_read), 2000, "the first sub-request of the long read on b")
    await env.cycles(SETTLE_CYCLES)
    # Check that the long read holds its tags behind its first sub-request
    seen = await occupancy(env, A2B)
    env.log.info("A2B holds %d tags with the long read waiting for NPH credits on b", seen.tags_busy)
    env.check(seen.tags_busy > SHORT_READS * SUBS + 1, "A2B holds %d tags, so no tag of the long read is "
              "reserved behind its first sub-request" % seen.tags_busy)
    env.check(len(peer.for_read(long_read)) == 1, "%d sub-requests of the long read left on b, expected one" % (
        len(peer.for_read(long_read))))
    return reads + [long_read], firsts + peer.for_read(long_read)


def fail_firsts(bench, reads, firsts, behind=False):
    """Answer the first sub-request of every read with Completer Abort, and with behind the held later ones of
    that read right after it; return the aborts."""
    peer = bench.peer
    sent = []
    for read, sub in zip(reads, firsts):
        peer.waiting.remove(sub)
        sent += peer.answer(sub, status=T.CPL_CA)
        if behind:
            for later in peer.for_read(read)[1:]:
                peer.waiting.remove(later)
                peer.answer(later)
    return sent


async def calibrate(bench):
    """One round without a down event: how long the tracker takes to free every tag after the aborts."""
    env = bench.env
    reads, firsts = await hold_reads(bench, 0)
    watch = TagWatch(env)
    task = cocotb.start_soon(watch.run())
    sent = fail_firsts(bench, reads, firsts)
    await env.wait_for(lambda: all(cpl.done_cycle is not None for cpl in sent), 2000, "the aborts taken on b")
    first = sent[0].done_cycle
    last = max(cpl.done_cycle for cpl in sent)
    await env.wait_for(lambda: watch.samples and watch.samples[-1][1] == 0, TAG_POLL_CYCLES,
                       "every A2B tag free after the aborts")
    watch.stop()
    await task
    free = min(cycle for cycle, busy in watch.samples if busy == 0)
    env.log.info("calibration: %d aborts taken on b in cycles %d to %d, every tag free by cycle %d (%d cycles "
                 "after the last abort)", len(sent), first, last, free, free - last)
    env.log.info("calibration: busy tags %s", ", ".join("%d@%d" % (busy, cycle - first)
                                                        for cycle, busy in watch.samples[:60]))
    await env.wait_for(lambda: all(completion_set_done(read.raw, bench.requester.of(read)) for read in reads),
                       2000, "the abort answers on a")
    await env.quiesce()
    return free - first


async def place_down(bench, number, kind, delay, trigger, what):
    """Take a down delay cycles after the first cycle in which trigger holds; return the down cycle."""
    env = bench.env
    planned = []

    def place(cycle):
        env.log.info("trial %d: %s in cycle %d, %s of a planned in cycle %d", number, what, cycle, kind,
                     cycle + delay)
        planned.append(cycle + delay)
        bench.at(cycle + delay - 2, lambda: go_down(bench, kind))
    bench.when(trigger, place)
    await env.wait_for(lambda: planned and env.cycle >= planned[0], TIMEOUT_WAIT_CYCLES, "the down event")
    return planned[0]


async def relink_after(bench, number, kind, down, down_cycles):
    """Raise link_up_a again after down_cycles low."""
    env = bench.env
    link_low = down + (kind == "hot")
    await env.wait_for(lambda: env.cycle >= link_low + down_cycles - 1, down_cycles + 4, "the relink cycle")
    await env.a.link_up()
    low = [cycle for cycle in bench.link_low if cycle >= down - 1]
    env.log.info("trial %d: link_up_a low in cycles %d to %d", number, low[0], low[-1])
    # Allow a longer down, because the partner waits for init_valid, which is low from the second cycle of down
    # until the old link's flush has ended
    env.check(low[0] == link_low and low[-1] >= link_low + down_cycles - 1,
              "trial %d: link_up_a low in cycles %d to %d, planned %d to at least %d" % (
                  number, low[0], low[-1], link_low, link_low + down_cycles - 1))
    if kind == "hot":
        env.check(bench.pulses[-1] + 1 == down, "trial %d: hot reset pulse in cycle %d, planned %d" % (
            number, bench.pulses[-1], down - 1))


async def check_tags_back(bench, label, quarantine):
    """Every A2B tag is free two sweep rounds after quiescence, or once quarantine has passed if it applies."""
    env = bench.env
    await env.cycles(WALK_CYCLES)
    seen = await occupancy(env, A2B)
    if not seen.tags_busy:
        return
    env.log.info("%s: A2B occupancy %r after quiescence", label, seen)
    start = env.cycle
    later = seen
    while later.tags_busy and env.cycle - start < TAG_RETURN_CYCLES:
        await env.cycles(256)
        later = await occupancy(env, A2B)
    back = "came back %d cycles later" % (env.cycle - start) if not later.tags_busy else \
        "%d were still in use %d cycles later" % (later.tags_busy, env.cycle - start)
    if quarantine:
        env.check(not later.tags_busy, "%s: %d A2B tags in use after quiescence, %s" % (label, seen.tags_busy, back))
        return
    bench.leaks.append((label, seen.tags_busy))
    env.fail("%s: %d A2B tags in use after quiescence with every sub-request answered, %s (%r)" % (
        label, seen.tags_busy, back, later))


async def trial(bench, relink, number, kind, delay, down_cycles, cause="abort", later="complete"):
    """Fail the reads of a, take a down event of a delay cycles after the first failure, and read again at once.

    cause "abort" answers the first sub-request of every read with CA on b, and the down event is placed after
    the first one is taken. cause "timeout" leaves it unanswered, and the down event is placed after the first
    timeout answer leaves on a. The later sub-requests of each read are complete before it fails, pending until
    b answers them just after the down event, or answered right behind the abort ("behind"), so that their
    tags are free again while the walks may still be queued. With "reserved", 61 reads have their later
    sub-requests pending and one long read has only its first sub-request sent. Its abort comes last, so
    its walk waits behind 61 others, and its reserved tags are cancelled by the down and freed as soon as
    b grants NPH credits again, while the other later tags are freed only as b answers them.
    """
    env, peer, requester = bench.env, bench.peer, bench.requester
    label = "trial %d (%s of a %d cycles after the first %s, %d cycles down, later sub-requests %s)" % (
        number, kind, delay, cause, down_cycles, later)
    requester.seen.clear()
    if later == "reserved":
        reads, firsts = await hold_reads_reserved(bench, number)
    else:
        reads, firsts = await hold_reads(bench, number, later == "complete")
    if cause == "abort":
        sent = fail_firsts(bench, reads, firsts, later == "behind")
        down = await place_down(bench, number, kind, delay, lambda: sent[0].done_cycle is not None,
                                "first abort taken on b")
        failed = sum(cpl.done_cycle is not None and cpl.done_cycle < down for cpl in sent)
    else:
        for sub in firsts:
            peer.waiting.remove(sub)
        down = await place_down(bench, number, kind, delay, lambda: any(requester.of(read) for read in reads),
                                "first timeout answer on a")
        failed = sum(bool(requester.of(read)) for read in reads)
    env.log.info("%s: %d of %d reads failed before the down event in cycle %d", label, failed, len(reads), down)
    await relink_after(bench, number, kind, down, down_cycles)

    # Configure function a again and read at once
    if later == "reserved":
        free_nph(env.b)
    peer.answer_all()
    peer.auto = True
    await relink.restore()
    base = (number * TRIAL_BYTES + TRIAL_BYTES // 2) % WINDOW_BYTES
    fresh = [Read(env, bench.tags, 2, base + 4 * READ_DW * k, READ_DW) for k in range(NEW_READS)]
    for read in fresh:
        env.a.inject(read.raw)
    await env.wait_for(lambda: fresh[0].raw.done_cycle is not None, 2000, "the first new read taken on a")
    env.log.info("%s: first new read taken in cycle %d", label, fresh[0].raw.done_cycle)

    # Every new read ends in exactly one completion set
    for _ in range(ANSWER_CYCLES):
        if all(completion_set_done(read.raw, requester.of(read)) for read in fresh):
            break
        await env.next_cycle()
    missing = [read for read in fresh if not completion_set_done(read.raw, requester.of(read))]
    if missing:
        details = []
        for read in missing[:4]:
            subs = peer.for_read(read)
            details.append("%r (sub-request tags %s, %d completions)" % (
                read, [T.parse(raw.dws)["tag"] for raw in subs], len(requester.of(read))))
        seen = await occupancy(env, A2B)
        env.fail("%s: %d of %d new reads unanswered after %d cycles, %s; A2B occupancy %r" % (
            label, len(missing), len(fresh), ANSWER_CYCLES, "; ".join(details), seen))
    for read in fresh:
        check_read(env, requester, read, expected_pieces(env, read, MRRS, RESET_MPS))

    # No read of the old link is answered on the new link
    late = [(read, cpl) for read in reads for cpl in requester.of(read) if cpl.first_beat_cycle > down]
    env.check(not late, "%s: %d answers to reads of the old link left on the new link, the first %r in cycle %s" % (
        label, len(late), late[0][0] if late else None, late[0][1].first_beat_cycle if late else None))

    # Every tag comes back
    await env.quiesce()
    unexpected = await counter_raw(env, 1, EVT_CPL_UNEXP)
    env.check(unexpected == env.model.counters[1][EVT_CPL_UNEXP], "%s: CPL_UNEXP of b reads %d, the model has %d" % (
        label, unexpected, env.model.counters[1][EVT_CPL_UNEXP]))
    await check_tags_back(bench, label, quarantine=cause == "timeout")


async def race(dut, plan, numbers=None, spacing=0):
    """Run the trials of plan, each (kind, delays, down lengths, cause, state of the later sub-requests).

    The number of a trial places its reads. Trials are numbered from 1, or take numbers in order, so that a
    replay keeps the numbers of the sweep. spacing idle cycles go before every trial but the first.
    """
    env = Env(dut, watchdog=6000000)
    tags, peer, requester = await read_setup(env, mps=MPS, mrrs=MRRS, peer_mps=MPS, auto=False)
    bench = Bench(env, tags, peer, requester)
    relink = Relink(env, requester)
    span = await calibrate(bench)
    env.log.info("calibration: every tag free %d cycles after the first abort", span)
    number = 0
    for kind, delays, down_lengths, cause, later in plan:
        env.log.info("%s of a %s cycles after the first %s, down for %s cycles, later sub-requests %s", kind,
                     list(delays), cause, list(down_lengths), later)
        for down_cycles in down_lengths:
            for delay in delays:
                if number and spacing:
                    await env.cycles(spacing)
                number += 1
                await trial(bench, relink, numbers[number - 1] if numbers else number, kind, delay, down_cycles,
                            cause, later)
    env.log.info("%d trials, tags held after quiescence in %s", number, bench.leaks or "none")
    await finish(env)


@cocotb.test()
async def test_walk_link_down(dut):
    """Link-down of a for one and three cycles while the abort walks of 64 reads are queued."""
    await race(dut, [("link-down", CI_DELAYS, (1, 3), "abort", later) for later in LATER_STATES])


@cocotb.test()
async def test_walk_hot_reset(dut):
    """Hot reset pulse of a with one cycle of link-down while the abort walks of 64 reads are queued."""
    await race(dut, [("hot", CI_DELAYS, (1,), "abort", later) for later in LATER_STATES])


@cocotb.test()
async def test_walk_sweep(dut):
    """Both down events at every sixth cycle across the walks after aborts, and a few after timeouts."""
    plan = []
    for later in LATER_STATES:
        plan.append(("link-down", SWEEP_DELAYS, (1, 2, 3), "abort", later))
        plan.append(("hot", SWEEP_DELAYS, (1,), "abort", later))
    plan.append(("link-down", TIMEOUT_DELAYS, (1,), "timeout", "complete"))
    plan.append(("hot", TIMEOUT_DELAYS, (1,), "timeout", "complete"))
    await race(dut, plan)


@cocotb.test()
async def test_walk_timeout(dut):
    """Trials 577 and 593 of test_walk_sweep: a hot reset 128 cycles after the first abort with a long read's
    tags reserved, then a link-down 2 cycles after the first timeout answer.

    Trial 577 leaves cancelled sub-requests at the addresses that trial 593 reads again, and the scoreboard
    must not take them for the departures of the new sub-requests. In the sweep the old read's timeout has long
    passed by then, so the trials are spaced by more than a timeout.
    """
    await race(dut, [("hot", (SWEEP_DELAYS[REPLAY_ABORT - SWEEP_FIRST_HOT_RESERVED],), (1,), "abort", "reserved"),
                     ("link-down", TIMEOUT_DELAYS[:1], (1,), "timeout", "complete")],
               numbers=(REPLAY_ABORT, SWEEP_TRIALS + 1), spacing=TIMEOUT_WAIT_CYCLES)
