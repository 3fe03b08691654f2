# Tracker edge cases at the ports

import cocotb

from tb import tlp as T
from tb.bringup import finish, read_counters, BAR2_BASE, BAR4_BASE, ALLOWED_RIDS
from tb.contain import (check_idle_occupancy, check_completion_set, contain_setup, counter_raw, occupancy,
                        program_timeouts, Answers)
from tb.env import Env
from tb.ecc import request, stored_word
from tb.model import EVT_CPL_UNEXP, EVT_ECC_COR, EVT_ECC_UNCOR, EVT_HDR_PARITY
from tb.parity import find_read_queue, open_read, RQ_CHECK_LSB, RQ_HEADER_LSB
from tb.peer import HeldPeer
from tb.readmodel import failed_read_answer, failure_cycles, ANSWER_SLACK_CYCLES, CYCLES_PER_US

TIMEOUT_US = 10
QUARANTINE_US = 4
TAGS = 256
MODES = ((0, "completer-abort"), (3, "all-ones"))
EARLY_MARGIN = 60
PAIR_READS = 16
WINDOW_OFFSET_MASK = 0xFFFFFF

# Read queue word: header DW i at bit 106 + 32i, check bits of code word w from bit 234 + 8w
QUEUE_HEADER_LSB = RQ_HEADER_LSB
QUEUE_CHECK_LSB = RQ_CHECK_LSB
QUEUE_SINGLE_FLIPS = (
    ("arrival stamp", (5,)),
    ("fence", (25,)),
    ("translated address", (60,)),
    ("header parity", (103,)),
    ("Length in DW0", (QUEUE_HEADER_LSB + 3,)),
    ("tag in DW1", (QUEUE_HEADER_LSB + 32 + 9,)),
    ("requester ID in DW1", (QUEUE_HEADER_LSB + 32 + 18,)),
    ("address in DW2", (QUEUE_HEADER_LSB + 64 + 10,)),
    ("check bit of code word 2", (QUEUE_CHECK_LSB + 8 * 2 + 3,)),
)
QUEUE_DOUBLE_FLIP = ("two bits of code word 1", (70, 120))


class ReadIds:
    """Requester ID and tag pairs for raw reads of side a, never reused within a test."""

    def __init__(self):
        self.count = 0

    def take(self):
        rid = ALLOWED_RIDS[self.count % 3]
        tag = 0x40 + self.count // 3
        self.count += 1
        return rid, tag


def read_at(ids, offset, size, window=2):
    base = (BAR2_BASE if window == 2 else BAR4_BASE)[0]
    rid, tag = ids.take()
    return T.mem_read(base + offset, size, rid=rid, tag=tag)


def offset_of(raw):
    return T.parse(raw.dws)["address"] & WINDOW_OFFSET_MASK


def tag_of(raw):
    return T.parse(raw.dws)["tag"]


def sub_request_for(peer, offset):
    found = [raw for raw in peer.seen if offset_of(raw) == offset]
    return found[0] if found else None


def expected_failure(read, all_ones):
    fields = T.parse(read.dws)
    return failed_read_answer(fields["address"], fields["length"], fields["first_be"], fields["last_be"], 512, 256,
                              {0}, all_ones)


def check_single_set(env, answers, read, expected, what):
    """The read got exactly the pieces of one completion set."""
    seen = answers.of(read)
    got = [(T.parse(cpl.dws)["status"], T.parse(cpl.dws)["byte_count"], T.parse(cpl.dws)["lower_address"],
            cpl.length if cpl.has_data else 0) for cpl in seen]
    want = [(piece.status, piece.byte_count_field, piece.lower_address, piece.length_dw) for piece in expected]
    env.check(got == want, "%s %r: completions (status, byte count, lower address, DW) %s, expected %s" % (
        what, read, got, want))
    for cpl, piece in zip(seen, expected):
        if piece.all_ones:
            env.check(all(value == 0xFFFFFFFF for value in cpl.payload()),
                      "%s %r: synthesized piece does not carry all ones" % (what, read))


def quarantine_floor(read, timeout_us, quarantine_us):
    """Earliest cycle at which a tag of the read, failed by timeout, may leave the quarantine."""
    return read.done_cycle + failure_cycles(timeout_us)[0] + quarantine_us * CYCLES_PER_US


def check_tag_reuse(env, departures, floors):
    """No sub-request leaves with a tag before the quarantine of that tag's timed-out sub-request can have ended."""
    last = {}
    reused = 0
    for raw in sorted(departures, key=lambda item: item.first_beat_cycle):
        tag = tag_of(raw)
        previous = last.get(tag)
        if previous is not None and previous in floors:
            reused += 1
            env.check(raw.first_beat_cycle >= floors[previous],
                      "tag %d left again in cycle %d for %r, before the quarantine of its timed-out sub-request "
                      "could end (cycle %d)" % (tag, raw.first_beat_cycle, raw, floors[previous]))
        last[tag] = raw
    return reused


async def wait_timeout_answer(env, answers, read):
    await env.wait_for(lambda: answers.complete(read), TIMEOUT_US * CYCLES_PER_US + 2 * ANSWER_SLACK_CYCLES,
                       "the timeout answer of %r" % read)


async def unexpected_count(env):
    value = await counter_raw(env, 1, EVT_CPL_UNEXP)
    env.check(value == env.model.counters[1][EVT_CPL_UNEXP], "CPL_UNEXP of side b reads %d, the model has %d" % (
        value, env.model.counters[1][EVT_CPL_UNEXP]))
    return value


@cocotb.test()
async def test_quarantine_completion_before_end(dut):
    """A timed-out read's completion arrives just before its tag's quarantine can end: unexpected, no second set."""
    env = Env(dut, watchdog=200000)
    await contain_setup(env, timeout_us=TIMEOUT_US, quarantine_us=QUARANTINE_US)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    ids = ReadIds()
    floors = {}
    for number, (mode, name) in enumerate(MODES):
        await program_timeouts(env, mode=mode)
        offset = 0x4000 + 0x1000 * number
        read = env.a.inject(read_at(ids, offset, 256))
        await env.wait_for(lambda: sub_request_for(peer, offset) is not None, 400, "the sub-request on b")
        sub = sub_request_for(peer, offset)
        await wait_timeout_answer(env, answers, read)
        expected = expected_failure(read, mode != 0)
        check_single_set(env, answers, read, expected, "timed out (%s)" % name)
        floors[sub] = quarantine_floor(read, TIMEOUT_US, QUARANTINE_US)
        env.log.info("%s: read answered in cycle %d, tag %d in quarantine until cycle %d at the earliest", name,
                     answers.of(read)[0].first_beat_cycle, tag_of(sub), floors[sub])

        # Answer the sub-request shortly before its quarantine can end
        before = await unexpected_count(env)
        late = floors[sub] - EARLY_MARGIN
        env.check(env.cycle < late, "the timeout answer came too late to aim a completion inside the quarantine")
        await env.cycles(max(0, late - env.cycle))
        peer.answer(sub)
        await env.cycles(100)
        after = await unexpected_count(env)
        env.log.info("%s: late completion injected in cycle %d, CPL_UNEXP of b %d -> %d", name, late, before, after)
        env.check(after == before + 1, "the completion inside the quarantine was not counted as unexpected "
                  "(%d -> %d)" % (before, after))
        check_single_set(env, answers, read, expected, "after the late completion (%s)" % name)

        # A fresh read still completes
        fresh = env.a.inject(read_at(ids, offset + 0x800, 128))
        await env.wait_for(lambda: sub_request_for(peer, offset + 0x800) is not None, 400, "the fresh sub-request")
        peer.answer(sub_request_for(peer, offset + 0x800))
        await env.wait_for(lambda: answers.complete(fresh), 2000, "the fresh read's answer")
        check_completion_set(env, fresh, answers.of(fresh), "fresh read")

    await env.cycles(2 * QUARANTINE_US * CYCLES_PER_US + 200)
    reused = check_tag_reuse(env, peer.seen, floors)
    env.log.info("%d departures reused a timed-out tag", reused)
    peer.stop()
    await check_idle_occupancy(env)
    await finish(env)


@cocotb.test()
async def test_quarantine_tag_reuse(dut):
    """After the quarantine a read takes the tag again, a stale completion for it is unexpected, that read is whole."""
    env = Env(dut, watchdog=300000)
    await contain_setup(env, timeout_us=TIMEOUT_US, quarantine_us=QUARANTINE_US)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    ids = ReadIds()
    floors = {}
    for number, (mode, name) in enumerate(MODES):
        await program_timeouts(env, mode=mode)
        old_offset = 0x100000 * (number + 1)
        old = env.a.inject(read_at(ids, old_offset, 256, window=4))
        await env.wait_for(lambda: sub_request_for(peer, old_offset) is not None, 400, "the old sub-request on b")
        old_sub = sub_request_for(peer, old_offset)
        await wait_timeout_answer(env, answers, old)
        expected = expected_failure(old, mode != 0)
        check_single_set(env, answers, old, expected, "timed out (%s)" % name)
        floors[old_sub] = quarantine_floor(old, TIMEOUT_US, QUARANTINE_US)
        old_tag = tag_of(old_sub)
        env.log.info("%s: old read timed out on tag %d, quarantine ends in cycle %d at the earliest", name, old_tag,
                     floors[old_sub])

        # Take every tag with reads that the peer holds, so the quarantined tag is handed out as soon as it is free
        reads = {}
        for k in range(TAGS - 1):
            offset = 0x1000 * k + 0x40 * number
            reads[offset] = env.a.inject(read_at(ids, offset, 64))
        new_offset = 0x300000 + 0x10000 * number + 0x40
        reads[new_offset] = env.a.inject(read_at(ids, new_offset, 64, window=4))

        def reuser():
            found = [raw for raw in peer.seen if raw is not old_sub and raw.first_beat_cycle > old_sub.first_beat_cycle
                     and tag_of(raw) == old_tag]
            return found[0] if found else None
        await env.wait_for(lambda: reuser() is not None, 2 * QUARANTINE_US * CYCLES_PER_US + 3000,
                           "a sub-request on the timed-out tag %d" % old_tag)
        again = reuser()
        owner = reads[offset_of(again)]
        env.log.info("%s: tag %d left again in cycle %d for %r, %d of 256 reads on b", name, old_tag,
                     again.first_beat_cycle, owner, len(peer.held))

        # The stale answer to the old sub-request does not fit the new one
        before = await unexpected_count(env)
        peer.answer(old_sub)
        await env.cycles(100)
        after = await unexpected_count(env)
        env.check(after == before + 1, "the stale completion on the reused tag was not counted as unexpected "
                  "(%d -> %d)" % (before, after))
        env.check(not answers.of(owner), "the read on the reused tag was answered from the stale completion")

        # Answer every held read, the one on the reused tag included
        peer.answer_all()
        await env.wait_for(lambda: all(answers.complete(raw) for raw in reads.values()), 6000, "every read's answer")
        check_completion_set(env, owner, answers.of(owner), "read on the reused tag")
        env.check(all(T.parse(cpl.dws)["status"] == T.CPL_SC for cpl in answers.of(owner)),
                  "the read on the reused tag got an error status")
        check_single_set(env, answers, old, expected, "after the stale completion (%s)" % name)
        await env.quiesce()
        await read_counters(env)

    await env.cycles(2 * QUARANTINE_US * CYCLES_PER_US + 200)
    reused = check_tag_reuse(env, peer.seen, floors)
    env.check(reused >= len(MODES), "only %d departures reused a timed-out tag" % reused)
    peer.stop()
    await check_idle_occupancy(env)
    await finish(env)


# Two completions in one beat

class PairSender:
    """Starts two completions in the two halves of one receive beat on b, a set number of cycles after the
    sub-request's first egress beat."""

    def __init__(self, env):
        self.env = env
        self.departures = []
        self.plan = None
        original = env.b.tx.on_tlp

        def capture(raw):
            if raw.type == T.TYPE_MEM and not raw.has_data:
                self.departures.append(raw)
            original(raw)
        env.b.tx.on_tlp = capture
        env.hooks.append(self.tick)

    def arm(self, offset, gap, build):
        self.plan = {"offset": offset, "gap": gap, "build": build, "sent": None, "sub": None}
        return self.plan

    def tick(self, cycle):
        plan = self.plan
        if plan is None or plan["sent"] is not None:
            return
        for raw in self.departures:
            # Injected now, the pair is driven in the next cycle
            if offset_of(raw) == plan["offset"] and cycle + 1 >= raw.first_beat_cycle + plan["gap"] and \
                    self.env.b.rx.idle():
                plan["sub"] = raw
                plan["sent"] = plan["build"](raw)
                for cpl in plan["sent"]:
                    self.env.b.inject(cpl)
                return


async def pair_round(env, sender, peer, answers, ids, offset, size, gap, build):
    """One read answered by a pair of completions in one beat; return the read, the pair and the sub-request."""
    plan = sender.arm(offset, gap, build)
    read = env.a.inject(read_at(ids, offset, size))
    await env.wait_for(lambda: plan["sent"] is not None, 600, "the pair for the read at %#x" % offset)
    first, second = plan["sent"]
    sub = plan["sub"]
    if sub in peer.held:
        peer.held.remove(sub)
    await env.wait_for(lambda: first.done_cycle is not None and second.done_cycle is not None, 200,
                       "both completions taken")
    env.check(first.first_beat_cycle == second.first_beat_cycle,
              "the two completions started in cycles %d and %d, not in one beat" % (
                  first.first_beat_cycle, second.first_beat_cycle))
    await env.wait_for(lambda: answers.complete(read), 2000, "the answer to the read at %#x" % offset)
    await env.cycles(40)
    return read, first, sub


@cocotb.test()
async def test_two_completions_one_beat(dut):
    """One beat with a completion and its duplicate, and one beat with two pieces of one sub-request."""
    env = Env(dut, watchdog=100000)
    await contain_setup(env)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    sender = PairSender(env)
    ids = ReadIds()

    # Give the copy other data, so that the data returned shows which one was applied
    def duplicate(sub):
        cpls = peer.completions(sub, None)
        env.check(len(cpls) == 1, "a 32-byte sub-request was answered with %d completions" % len(cpls))
        header = cpls[0].hdr_dw
        return [cpls[0], T.RawTlp(cpls[0].dws[:header] + [value ^ 0xFFFFFFFF for value in cpls[0].dws[header:]])]

    # Send the duplicate pair 4 to 19 cycles after the departure
    for number in range(PAIR_READS):
        before = await unexpected_count(env)
        read, first, sub = await pair_round(env, sender, peer, answers, ids, 0x2000 * number, 32, 4 + number,
                                            duplicate)
        after = await unexpected_count(env)
        env.log.info("duplicate %d: pair in cycle %d, %d cycles after the departure, CPL_UNEXP %d -> %d", number,
                     first.first_beat_cycle, first.first_beat_cycle - sub.first_beat_cycle, before, after)
        check_completion_set(env, read, answers.of(read), "read answered twice in one beat")
        env.check(T.parse(answers.of(read)[0].dws)["status"] == T.CPL_SC and len(answers.of(read)) == 1,
                  "read answered twice in one beat: %d completions, status %d" % (
                      len(answers.of(read)), T.parse(answers.of(read)[0].dws)["status"]))
        env.check(after == before + 1, "the duplicate in half 1 was not counted as unexpected (%d -> %d)" % (
            before, after))
        env.check(answers.of(read)[0].payload() == first.payload(),
                  "read answered twice in one beat returned the data of the completion in half 1")

    # Two pieces of one sub-request, split at a 64-byte boundary
    peer.rcb = 64
    peer.rcb_cut = 1.0

    def pieces(sub):
        cpls = peer.completions(sub, None)
        env.check(len(cpls) == 2, "a 48-byte sub-request at 30h was cut into %d completions" % len(cpls))
        return cpls[:2]

    for number in range(PAIR_READS):
        before = await unexpected_count(env)
        read, first, sub = await pair_round(env, sender, peer, answers, ids, 0x2000 * number + 0x1030, 48,
                                            4 + number, pieces)
        after = await unexpected_count(env)
        check_completion_set(env, read, answers.of(read), "read with two pieces in one beat")
        env.check(after == before, "a piece of a split completion was taken as unexpected (%d -> %d)" % (
            before, after))

    peer.stop()
    await check_idle_occupancy(env)
    await finish(env)


# Bit errors in a read that waits for tags

class QueueFlip:
    """Flips chosen bits of a read's record as it is written into the read queue RAM, found by its header DW1
    and DW2 at the specified position."""

    def __init__(self, env, ram, raw, bits):
        self.env = env
        self.ram = ram
        self.pair = raw.dws[1] | (raw.dws[2] << 32)
        self.mask = sum(1 << bit for bit in bits)
        self.done = None
        self.reads = []
        env.hooks.append(self.sample)

    def sample(self, cycle):
        if self.done is not None and int(self.ram.re.value):
            self.reads.append((cycle, self.ram.raddr.value.to_unsigned()))

    def close(self):
        self.env.hooks.remove(self.sample)

    def holds(self, word):
        return (word >> (QUEUE_HEADER_LSB + 32)) & ((1 << 64) - 1) == self.pair

    async def run(self, max_cycles):
        ram = self.ram
        for _ in range(max_cycles):
            await self.env.next_cycle()
            if not int(ram.we.value) or not self.holds(ram.wdata.value.to_unsigned()):
                continue

            # Request the flip for the write due at the next edge, then look at what was stored
            address = ram.waddr.value.to_unsigned()
            clean = ram.wdata.value.to_unsigned()
            request(ram, address, self.mask)
            self.done = (self.env.cycle, address)
            await self.env.cycles(2)
            stored = stored_word(ram, address)
            self.env.check(stored is None or stored == clean ^ self.mask,
                           "%s word %d holds %#x after the flip, expected %#x" % (ram._path, address, stored or 0,
                                                                                  clean ^ self.mask))
            return self.done
        return None

    def read_after_write(self):
        if self.done is None:
            return []
        cycle, address = self.done
        return [seen for seen, word in self.reads if word == address and seen > cycle]


def expect_lost_read(env, raw):
    """A read whose stored record is uncorrectable: no sub-request, no completion, one ECC_UNCOR, no log."""
    read = open_read(env, raw)
    env.check(read is not None, "the model holds no open read for %r" % raw)
    board = env.scoreboard
    for sub in read.subs:
        if sub in board.requests[1 - read.index]:
            board.requests[1 - read.index].remove(sub)
        sub.state = "failed"
        sub.optional = True
        sub.fail_status = T.CPL_CA
        sub.data = {}
        sub.poison = []
    env.model.event(read.index, EVT_ECC_UNCOR)
    env.model.reads.finish(read)


@cocotb.test()
async def test_read_queue_bit_errors(dut):
    """Single-bit errors in reads waiting for tags are corrected, and a double-bit error loses its read quietly."""
    env = Env(dut, watchdog=200000)
    await contain_setup(env, timeout_us=TIMEOUT_US, quarantine_us=QUARANTINE_US)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    ids = ReadIds()
    ram = find_read_queue(env, 0)

    # Hold every tag with one-DW reads that the peer keeps
    holders = [env.a.inject(read_at(ids, 0x1000 * (number % 200) + 0x40 * (number // 200), 4))
               for number in range(TAGS)]
    await env.wait_for(lambda: len(peer.held) == TAGS, 6000, "every tag held on b")
    before = {event: await counter_raw(env, 0, event) for event in (EVT_ECC_COR, EVT_ECC_UNCOR, EVT_HDR_PARITY)}

    # Queue a good read, then one read per flip, then another good read
    cases = list(QUEUE_SINGLE_FLIPS) + [QUEUE_DOUBLE_FLIP]
    good = [env.a.inject(read_at(ids, 0x400000, 256, window=4))]
    targets = []
    flips = []
    for number, (what, bits) in enumerate(cases):
        raw = read_at(ids, 0x410000 + 0x1000 * number + 0x40, 192, window=4)
        flip = QueueFlip(env, ram, raw, bits)
        flips.append((cocotb.start_soon(flip.run(400)), flip))
        targets.append(env.a.inject(raw))
    good.append(env.a.inject(read_at(ids, 0x430000, 128, window=4)))
    for (task, flip), raw, (what, bits) in zip(flips, targets, cases):
        done = await task
        env.check(done is not None, "the record of %r (%s) was never written into %s" % (raw, what, ram._path))
        env.log.info("%s: bits %s of read queue word %d flipped in cycle %d", what, bits, done[1], done[0])
    double = targets[-1]
    expect_lost_read(env, double)
    for _ in QUEUE_SINGLE_FLIPS:
        env.model.event(0, EVT_ECC_COR)

    # Release the held tags and answer every later read at once
    await env.cycles(20)
    peer.hold = lambda raw: False
    peer.answer_all()
    singles = targets[:-1]
    await env.wait_for(lambda: all(answers.complete(raw) for raw in holders + good + singles), 6000,
                       "the answers of the queued reads")
    for (task, flip), (what, bits) in zip(flips, cases):
        env.check(flip.read_after_write(), "the record with the %s error was never read from the queue" % what)
        flip.close()
    for raw, (what, bits) in zip(singles, QUEUE_SINGLE_FLIPS):
        check_completion_set(env, raw, answers.of(raw), "read with a corrected %s error" % what)
        env.check(all(T.parse(cpl.dws)["status"] == T.CPL_SC for cpl in answers.of(raw)),
                  "read with a corrected %s error got an error status" % what)
    for raw in good:
        check_completion_set(env, raw, answers.of(raw), "good read next to the corrupted ones")

    # Expect one count per read on the ingress side, and nothing for the lost read past its timeout
    await env.cycles((TIMEOUT_US + 3) * CYCLES_PER_US)
    env.check(not answers.of(double), "the read with an uncorrectable record got completions %s" % answers.of(double))
    after = {event: await counter_raw(env, 0, event) for event in before}
    env.log.info("counters of side a before and after: %s", {event: (before[event], after[event]) for event in before})
    env.check(after[EVT_ECC_COR] == before[EVT_ECC_COR] + len(QUEUE_SINGLE_FLIPS),
              "ECC_COR of side a went from %d to %d for %d corrected reads" % (
                  before[EVT_ECC_COR], after[EVT_ECC_COR], len(QUEUE_SINGLE_FLIPS)))
    env.check(after[EVT_ECC_UNCOR] == before[EVT_ECC_UNCOR] + 1, "ECC_UNCOR of side a went from %d to %d" % (
        before[EVT_ECC_UNCOR], after[EVT_ECC_UNCOR]))
    env.check(after[EVT_HDR_PARITY] == before[EVT_HDR_PARITY], "HDR_PARITY of side a went from %d to %d" % (
        before[EVT_HDR_PARITY], after[EVT_HDR_PARITY]))
    peer.stop()
    await check_idle_occupancy(env)
    await finish(env)


# Bit errors in the tracker context

def tracker_ram(env, direction, path):
    """The RAM model of one tracker context copy, by its instance path below u_tag_<direction>."""
    handle = getattr(env.dut, "u_tag_" + direction)
    for part in path.split("."):
        child = None
        try:
            child = handle._id(part, extended=False)
        except Exception:
            name, _, index = part.partition("[")
            try:
                child = getattr(handle, name)[int(index.rstrip("]"))] if index else getattr(handle, name)
            except Exception:
                child = None
        env.check(child is not None, "no instance %s below u_tag_%s, so the tracker context cannot be corrupted" % (
            path, direction))
        handle = child
    return handle


def flip_row(env, ram, row, bits):
    """Flip bits of a stored word now and check that the stored word changed by exactly them."""
    mask = sum(1 << bit for bit in bits)
    old = stored_word(ram, row)
    request(ram, row, mask)
    return old, mask


def check_flipped(env, ram, row, old, mask, what):
    new = stored_word(ram, row)
    env.check(old is None or new == old ^ mask, "%s: %s word %d holds %#x, expected %#x" % (
        what, ram._path, row, new or 0, (old or 0) ^ mask))


class SkipModel:
    """Keeps chosen completions from the model, for a completion that the tracker drops without a count."""

    def __init__(self, env, side):
        self.skip = set()
        original = side.rx.on_accept

        def hook(raw):
            if id(raw) not in self.skip:
                original(raw)
        side.rx.on_accept = hook


@cocotb.test()
async def test_tracker_context_errors(dut):
    """Single-bit errors in the tracker context are corrected, and an uncorrectable count fails the read."""
    env = Env(dut, watchdog=200000)
    await contain_setup(env, timeout_us=TIMEOUT_US, quarantine_us=QUARANTINE_US)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    skipper = SkipModel(env, env.b)
    ids = ReadIds()
    static = tracker_ram(env, "a2b", "u_emit.u_static.u_ram")
    stamp = tracker_ram(env, "a2b", "u_sweep.u_stamp.u_ram")
    counts = [tracker_ram(env, "a2b", "u_lanes.g_read[%d].u_count.u_ram" % half) for half in range(2)]
    before = {event: await counter_raw(env, 1, event) for event in (EVT_ECC_COR, EVT_ECC_UNCOR, EVT_CPL_UNEXP)}

    # Correct one flipped bit in the emitter copy and one in the stamp of outstanding reads
    corrected = []
    for number, (ram, bit, what) in enumerate(((static, 10, "emitter copy"), (stamp, 3, "stamp"))):
        offset = 0x8000 + 0x1000 * number
        read = env.a.inject(read_at(ids, offset, 256))
        await env.wait_for(lambda: sub_request_for(peer, offset) is not None, 400, "the sub-request on b")
        sub = sub_request_for(peer, offset)
        await env.cycles(4)
        old, mask = flip_row(env, ram, tag_of(sub), (bit,))
        await env.cycles(2)
        check_flipped(env, ram, tag_of(sub), old, mask, what)
        env.log.info("%s of tag %d: bit %d flipped", what, tag_of(sub), bit)
        corrected.append((read, sub, what))

    # Let the sweep read the stamp twice, then answer both reads
    await env.cycles(600)
    for read, sub, what in corrected:
        peer.answer(sub)
        await env.wait_for(lambda: answers.complete(read), 2000, "the answer of the read with a corrected %s" % what)
        check_completion_set(env, read, answers.of(read), "read with a corrected %s" % what)
        env.check(all(T.parse(cpl.dws)["status"] == T.CPL_SC for cpl in answers.of(read)),
                  "read with a corrected %s got an error status" % what)
    await env.cycles(40)
    seen = await counter_raw(env, 1, EVT_ECC_COR)
    env.log.info("ECC_COR of side b went from %d to %d", before[EVT_ECC_COR], seen)
    env.check(seen >= before[EVT_ECC_COR] + 2, "ECC_COR of side b went from %d to %d after corrected words in "
              "the emitter copy and the stamp" % (before[EVT_ECC_COR], seen))

    # The count of a corrected word is open, so the model takes the value read
    env.model.event(1, EVT_ECC_COR)
    env.model.counters[1][EVT_ECC_COR] = seen

    # Fail a read whose allocation count copy is uncorrectable, in each completion mode
    quarantined = 0
    for number, (mode, name) in enumerate(MODES):
        await program_timeouts(env, mode=mode)
        offset = 0xA000 + 0x1000 * number
        read = env.a.inject(read_at(ids, offset, 256))
        await env.wait_for(lambda: sub_request_for(peer, offset) is not None, 400, "the sub-request on b")
        sub = sub_request_for(peer, offset)
        await env.cycles(4)
        flips = [(ram, flip_row(env, ram, tag_of(sub), (2, 9))) for ram in counts]
        await env.cycles(2)
        for ram, (old, mask) in flips:
            check_flipped(env, ram, tag_of(sub), old, mask, "count copy")
        uncor = await counter_raw(env, 1, EVT_ECC_UNCOR)

        # The completion is dropped without a count, and the read fails in the selected mode
        model_read = env.model.reads.read_for(0, T.parse(read.dws))
        env.check(model_read is not None, "the model holds no open read for %r" % read)
        cpls = peer.completions(sub, None)
        peer.held.remove(sub)
        for cpl in cpls:
            skipper.skip.add(id(cpl))
        model_sub = model_read.subs[0]
        env.model.reads.release(1, model_sub)
        model_sub.state = "failed"
        model_sub.quarantined = True
        model_sub.fail_status = T.CPL_CA
        model_sub.data = {}
        model_sub.poison = []
        env.model.event(1, EVT_ECC_UNCOR)
        env.model.reads.advance(model_read)
        for cpl in cpls:
            env.b.inject(cpl)
        await env.wait_for(lambda: answers.complete(read), 2000, "the answer of the read with a bad count copy")
        await env.cycles(40)
        check_single_set(env, answers, read, expected_failure(read, mode != 0), "bad count copy (%s)" % name)
        after = await counter_raw(env, 1, EVT_ECC_UNCOR)
        env.log.info("%s: tag %d with an uncorrectable count copy, ECC_UNCOR of b %d -> %d", name, tag_of(sub),
                     uncor, after)
        env.check(after == uncor + 1, "ECC_UNCOR of side b went from %d to %d for one uncorrectable count copy" % (
            uncor, after))
        quarantined += 1

    # The failed tags are quarantined, not lost
    seen = await occupancy(env, 0)
    env.log.info("A2B occupancy after the failures: %r", seen)
    env.check(seen.tags_quarantined == quarantined, "A2B occupancy %r, expected %d tags in quarantine" % (
        seen, quarantined))
    unexpected = await counter_raw(env, 1, EVT_CPL_UNEXP)
    env.check(unexpected == before[EVT_CPL_UNEXP], "CPL_UNEXP of side b counted %d dropped completions" % (
        unexpected - before[EVT_CPL_UNEXP]))
    await env.cycles(2 * QUARANTINE_US * CYCLES_PER_US + 400)
    peer.stop()
    await check_idle_occupancy(env, what="after two quarantine periods")
    await finish(env)
