# Containment, completion timeout and orphan tests

import random

import cocotb

from tb import tlp as T
from tb.bringup import (finish, config_read, random_read, random_write, BAR2_BASE, BAR4_BASE, ALLOWED_RIDS, DEVICE)
from tb.contain import (Answers, check_completion_set, check_idle_occupancy, completion_set_done, contain_setup,
                        counter_raw, occupancy, program_timeouts, relink, set_bus_master, take_down, wait_answers,
                        CMD_BUS_MASTER, CMD_MEMORY)
from tb.env import Env
from tb.model import EVT_CPL_TIMEOUT, EVT_CPL_UNEXP, EVT_PEER_DROP, EVT_TX_NULLIFIED, CAP_AER, swap32
from tb.peer import HeldPeer
from tb.reads import MEET_MARGIN_CYCLES
from tb.readmodel import (answer_window, failed_read_answer, failure_cycles, timeout_ticks, ANSWER_SLACK_CYCLES,
                          CYCLES_PER_US, HANDOVER_CYCLES)

REQUESTERS = ALLOWED_RIDS[:3]
FIRST_TAG = 0x40
TAGS = 256
FLUSH_TARGET_CYCLES = 2048
REARM_TARGET_CYCLES = 256
AER_UNCOR_STATUS = CAP_AER + 0x04
AER_COMPLETION_TIMEOUT = 1 << 14
WINDOW_OFFSET_MASK = 0xFFFFF


class RequestIds:
    """Requester ID and tag pairs for raw reads, never reused within a test."""

    def __init__(self):
        self.next = {}

    def take(self, index, rid=None):
        rid = rid if rid is not None else REQUESTERS[sum(self.next.values()) % len(REQUESTERS)]
        tag = self.next.get((index, rid), FIRST_TAG)
        if tag > 0x3FF:
            raise AssertionError("requester %04x of side %d ran out of tags" % (rid, index))
        self.next[(index, rid)] = tag + 1
        return rid, tag


def window_read(index, offset, size, ids, window=2):
    base = (BAR2_BASE if window == 2 else BAR4_BASE)[index]
    rid, tag = ids.take(index)
    return T.mem_read(base + offset, size, rid=rid, tag=tag)


def check_answer(env, answers, raw, expected, what):
    """Compare one read's completions with the pieces the read model gives for it."""
    seen = answers.of(raw)
    got = [(T.parse(cpl.dws)["status"], T.parse(cpl.dws)["byte_count"], T.parse(cpl.dws)["lower_address"],
            cpl.length if cpl.has_data else 0) for cpl in seen]
    want = [(piece.status, piece.byte_count_field, piece.lower_address, piece.length_dw) for piece in expected]
    env.check(got == want, "%s %r: completions (status, byte count, lower address, DW) %s, expected %s" % (
        what, raw, got, want))
    for cpl, piece in zip(seen, expected):
        if piece.all_ones:
            env.check(all(value == 0xFFFFFFFF for value in cpl.payload()),
                      "%s %r: failed piece at %#x does not carry all ones" % (what, raw, piece.first_byte))


def xlat_offset(address):
    return address & WINDOW_OFFSET_MASK


def forwarded(env, raw):
    """The read model's record of a forwarded read."""
    reads = env.model.reads
    for read in reads.recent + reads.open_reads:
        if read.raw is raw:
            return read
    raise AssertionError("the model holds no forwarded read %r" % raw)


# Peer link-down with reads outstanding

async def link_down_flush(env, all_ones):
    await contain_setup(env, mode=3 if all_ones else 0)
    board = env.scoreboard
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    ids = RequestIds()
    reads = []
    for number in range(TAGS):
        reads.append(env.a.inject(window_read(0, 0x1000 * (number % 200) + 0x40 * (number % 60), 64, ids)))
    await env.wait_for(lambda: len(board.tags[1]) == TAGS, 8000, "256 sub-requests outstanding on b")
    await env.cycles(20)
    seen = await occupancy(env, 0)
    env.log.info("A2B occupancy with %d reads outstanding: %r", TAGS, seen)
    env.check((seen.tags_busy, seen.tags_quarantined, seen.reads_waiting) == (TAGS, 0, 0),
              "A2B occupancy with 256 reads outstanding: %r, expected 256 tags busy" % seen)

    # Take side b down and wait for every answer on side a
    down = await take_down(env, 1, hot=False)
    peer.stop()
    await wait_answers(env, answers, reads, 8000, "the answers to every read on side a")
    last = max(cpl.first_beat_cycle for raw in reads for cpl in answers.of(raw))
    mode = "all-ones" if all_ones else "completer-abort"
    env.log.info("MEASURED peer link-down with 256 reads outstanding, %s mode: last answer %d cycles after "
                 "link_up fell (target %d)", mode, last - down, FLUSH_TARGET_CYCLES)
    env.check(last - down <= FLUSH_TARGET_CYCLES, "reads answered %d cycles after the link-down, beyond %d" % (
        last - down, FLUSH_TARGET_CYCLES))
    for raw in reads:
        fields = T.parse(raw.dws)
        expected = failed_read_answer(fields["address"], fields["length"], fields["first_be"], fields["last_be"], 512,
                                      256, {0}, all_ones)
        check_answer(env, answers, raw, expected, "flushed")

    # Check the survivor's credits and the occupancy
    await env.quiesce()
    env.check(env.a.outstanding_credits() == [0, 0, 0, 0], "a: credits not returned at quiescence %s" %
              env.a.outstanding_credits())
    await check_idle_occupancy(env)
    await finish(env, check_credits=False)


@cocotb.test()
async def test_read_link_down(dut):
    """Peer link-down with 256 reads outstanding, completer-abort mode: all answered within 2,048 cycles."""
    env = Env(dut, watchdog=100000)
    await link_down_flush(env, all_ones=False)


@cocotb.test()
async def test_read_link_down_all_ones(dut):
    """Peer link-down with 256 reads outstanding, all-ones mode: all answered within 2,048 cycles."""
    env = Env(dut, watchdog=100000)
    await link_down_flush(env, all_ones=True)


# Re-arm after the peer comes back

@cocotb.test()
async def test_rearm(dut):
    """After a peer link-down, traffic flows within 256 cycles of Bus Master Enable."""
    env = Env(dut, watchdog=150000)
    await contain_setup(env)
    board = env.scoreboard
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    ids = RequestIds()
    reads = [env.a.inject(window_read(0, 0x2000 + 0x100 * number, 256, ids)) for number in range(64)]
    await env.wait_for(lambda: len(board.tags[1]) == 64, 4000, "64 sub-requests outstanding on b")
    await take_down(env, 1, hot=False)
    peer.stop()
    await wait_answers(env, answers, reads, 4000, "the flush answers on side a")

    # Bring b back without Bus Master Enable: writes are dropped, reads answered on a
    await env.b.link_up()
    await env.b.rc.enumerate(timeout=20, timeout_unit="us")
    device = env.b.rc.find_device(DEVICE)
    env.check(device is not None, "b: root complex did not find the function again")
    await device.enable_device()
    env.b.device = device
    probe_write = env.a.inject(random_write(0, window=2, max_bytes=64))
    probe_read = env.a.inject(window_read(0, 0x8000, 64, ids))
    await env.quiesce()
    env.check(env.model.counters[0][EVT_PEER_DROP] >= 1, "the write toward b without Bus Master Enable was not "
              "predicted as dropped")
    check_completion_set(env, probe_read, answers.of(probe_read), "read while b was not usable")

    # Measure from the configuration write that sets Bus Master Enable
    bme = await set_bus_master(env, 1)
    write = env.a.inject(T.mem_write(BAR2_BASE[0] + 0x100, bytes(range(64)), rid=0x0100))
    read = env.a.inject(window_read(0, 0x9000, 64, ids))
    await env.quiesce()
    first_read = min(cpl.first_beat_cycle for cpl in answers.of(read))
    write_cycles = write.egress_first_beat - bme.done_cycle
    read_cycles = forwarded(env, read).subs[0].departed - bme.done_cycle
    env.log.info("MEASURED re-arm: first forwarded write %d cycles and first read sub-request %d cycles after "
                 "Bus Master Enable was set on b (target %d)", write_cycles, read_cycles, REARM_TARGET_CYCLES)
    env.check(write_cycles <= REARM_TARGET_CYCLES and read_cycles <= REARM_TARGET_CYCLES,
              "traffic resumed %d (write) and %d (read) cycles after Bus Master Enable, target %d" % (
                  write_cycles, read_cycles, REARM_TARGET_CYCLES))
    env.log.info("read answered with data %d cycles after Bus Master Enable", first_read - bme.done_cycle)
    await check_idle_occupancy(env)
    await finish(env)


@cocotb.test()
async def test_fast_rearm(dut):
    """Reads queued toward b when it goes down never leave on b, even when b is usable again at once."""
    env = Env(dut, watchdog=150000)
    await contain_setup(env)
    answers = Answers(env, env.a)
    ids = RequestIds()

    # Hold the sub-requests in the queue toward b by withholding its non-posted credits
    env.b.tx.mode[2] = "starve"
    env.b.tx.release(2)
    env.b.tx.limit[2] = env.b.tx.consumed[2]
    stale = [env.a.inject(window_read(0, 0x4000 + 0x200 * number, 512, ids)) for number in range(8)]
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in stale), 2000, "the reads to enter")
    await env.cycles(200)
    env.check(not answers.seen, "a read was answered while its sub-requests waited for credits")

    # Down and straight back up, with Bus Master Enable in the first cycles
    # Wait for the advertisement to settle, two cycles after link_up falls
    await take_down(env, 1, hot=False)
    await env.cycles(6)
    env.b.tx.mode[2] = "free"
    bus_capture = T.RawTlp([T.dw0(T.FMT_3DW_D, T.TYPE_CFG0, 1), (0x0000 << 16) | (0x80 << 8) | 0x0F,
                            (1 << 24) | 0x04, swap32(CMD_MEMORY | CMD_BUS_MASTER)])
    env.b.on_link_up = lambda: env.b.inject(bus_capture)
    await env.b.link_up()
    env.b.on_link_up = None
    # Function b came back with its reset Max Payload Size of 128 bytes, so larger completions would be malformed
    peer = HeldPeer(env, env.b, hold=lambda raw: False, mps=128)
    await wait_answers(env, answers, stale, 4000, "the answers to the queued reads")
    for raw in stale:
        fields = T.parse(raw.dws)
        expected = failed_read_answer(fields["address"], fields["length"], fields["first_be"], fields["last_be"], 512,
                                      256, {0, 1}, False)
        check_answer(env, answers, raw, expected, "flushed while queued")
    await env.cycles(FLUSH_TARGET_CYCLES)
    spans = [(xlat_offset(T.parse(raw.dws)["address"]), 512) for raw in stale]
    leaked = [hex(address) for address in peer.addresses()
              if any(low <= xlat_offset(address) < low + size for low, size in spans)]
    env.check(not leaked, "queued sub-requests of the flushed reads left on b: %s" % leaked)

    # New reads toward b flow
    fresh = [env.a.inject(window_read(0, 0x8000 + 0x200 * number, 512, ids)) for number in range(8)]
    await env.quiesce()
    for raw in fresh:
        check_completion_set(env, raw, answers.of(raw), "read after the re-arm")
        env.check(all(T.parse(cpl.dws)["status"] == T.CPL_SC for cpl in answers.of(raw)),
                  "read %r after the re-arm was not answered with data" % raw)
    peer.stop()
    await finish(env)


# Completion timeouts

def timeout_margins(env, answers, reads, timeout_us):
    """Worst early and late margin of the timeout answers, in cycles, against the specification's window."""
    early = late = None
    for raw in reads:
        first = min(cpl.first_beat_cycle for cpl in answers.of(raw))
        start, stop = answer_window(raw.first_beat_cycle, timeout_us)
        early = first - start if early is None else min(early, first - start)
        late = stop - first if late is None else min(late, stop - first)
        env.check(start <= first <= stop, "%r answered %d cycles after its first beat, outside %d to %d" % (
            raw, first - raw.first_beat_cycle, start - raw.first_beat_cycle, stop - raw.first_beat_cycle))
    return early, late


async def silent_peer_wave(env, answers, ids, timeout_us, count, offset):
    """count reads of 256 bytes toward a peer that answers nothing; each must end by timeout."""
    board = env.scoreboard
    await program_timeouts(env, timeout_us=timeout_us)
    before_b = env.model.counters[1][EVT_CPL_TIMEOUT]
    reads = [env.a.inject(window_read(0, offset + 0x100 * number, 256, ids)) for number in range(count)]
    def outstanding():
        return len([sub for sub in board.tags[1].values() if not sub.read.finished])
    for _ in range(4000):
        if outstanding() == TAGS:
            break
        await env.next_cycle()
    else:
        env.fail("%d of %d tags outstanding on b 4000 cycles after %d reads were sent (%d entered)" % (
            outstanding(), TAGS, count, sum(1 for raw in reads if raw.done_cycle is not None)))
    env.log.info("%d reads sent, %d tags outstanding on b", count, TAGS)
    first_wave = reads[:TAGS]
    await wait_answers(env, answers, first_wave, timeout_us * CYCLES_PER_US + 2 * ANSWER_SLACK_CYCLES,
                       "the timeout answers of the first reads")
    await env.cycles(20)
    seen = await occupancy(env, 0)
    env.log.info("A2B occupancy once the first %d reads timed out: %r", TAGS, seen)
    env.check(seen.tags_quarantined == TAGS and seen.tags_busy == TAGS,
              "A2B occupancy after %d timeouts: %r, expected 256 tags busy and in quarantine" % (TAGS, seen))
    await wait_answers(env, answers, reads, 3 * timeout_us * CYCLES_PER_US, "the timeout answers of every read")
    for raw in reads:
        check_completion_set(env, raw, answers.of(raw), "timed out")
        env.check(T.parse(answers.of(raw)[0].dws)["status"] == T.CPL_CA, "timed-out read %r did not get CA" % raw)
    early, late = timeout_margins(env, answers, reads, timeout_us)
    env.log.info("MEASURED CPL_TIMEOUT %d us (%d ticks): %d reads answered between timeout + %d cycles and timeout "
                 "+ 2 us - %d cycles (worst early and late margins, window 800 cycles)", timeout_us,
                 timeout_ticks(timeout_us), count, early, late)
    timeouts = await counter_raw(env, 1, EVT_CPL_TIMEOUT)
    env.check(timeouts - before_b == count, "CPL_TIMEOUT of side b rose by %d, expected %d" % (
        timeouts - before_b, count))
    return reads


@cocotb.test()
async def test_read_waits_for_tags(dut):
    """More reads than tags toward a silent peer: each ends between its timeout and 2 us later, at 10 and 20 us."""
    env = Env(dut, watchdog=150000)
    quarantine_us = 10
    await contain_setup(env, timeout_us=10, quarantine_us=quarantine_us)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    ids = RequestIds()
    count = 300

    for number, timeout_us in enumerate((10, 20)):
        env.log.info("wave %d: %d reads, CPL_TIMEOUT %d us", number + 1, count, timeout_us)
        # Keep the waves apart in the window, because sub-requests are matched by address
        await silent_peer_wave(env, answers, ids, timeout_us, count, 0x40_000 * (number + 1))
        peer.held.clear()
        await env.cycles(2 * quarantine_us * CYCLES_PER_US + 800)
        await env.quiesce(max_cycles=20000)
        await check_idle_occupancy(env, what="two quarantine periods after the last timeout")

    # AER Completion Timeout is reported by the function that issued the sub-requests
    status_b = await config_read(env, 1, AER_UNCOR_STATUS)
    status_a = await config_read(env, 0, AER_UNCOR_STATUS)
    env.check(status_b & AER_COMPLETION_TIMEOUT, "AER Completion Timeout not set on b (%#x)" % status_b)
    env.check(not status_a & AER_COMPLETION_TIMEOUT, "AER Completion Timeout set on a (%#x)" % status_a)
    env.check(await counter_raw(env, 0, EVT_CPL_TIMEOUT) == 0, "CPL_TIMEOUT counted on side a")
    peer.stop()
    await finish(env)


@cocotb.test()
async def test_completion_meets_timeout(dut):
    """Completions aimed at the cycle their entry times out end their read in exactly one completion set."""
    env = Env(dut, watchdog=140000)
    timeout_us = 10
    await contain_setup(env, timeout_us=timeout_us, quarantine_us=20)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b)
    ids = RequestIds()
    earliest, latest = failure_cycles(timeout_us)
    slack = answer_window(0, timeout_us)[1]
    last_win = latest + HANDOVER_CYCLES + MEET_MARGIN_CYCLES
    offsets = list(range(earliest - 2 * MEET_MARGIN_CYCLES, last_win + MEET_MARGIN_CYCLES, 12))
    env.log.info("tick arithmetic: %d ticks, the entry runs out %d to %d cycles after its stamp and is answered "
                 "%d cycles later at most; completions sent %d to %d cycles after each read", timeout_ticks(timeout_us),
                 earliest, latest, HANDOVER_CYCLES, offsets[0], offsets[-1])

    # Space the reads so that only one answer is in doubt at a time
    outcomes = []

    async def one_read(number, offset):
        raw = env.a.inject(window_read(0, 0x2000 + 0x100 * number, 256, ids))
        await env.wait_for(lambda: raw.done_cycle is not None, 400, "read %d to enter" % number)
        await env.wait_for(lambda: any(T.parse(sub.dws)["address"] & 0xFFFFF == 0x2000 + 0x100 * number
                                       for sub in peer.held), 400, "the sub-request of read %d on b" % number)
        sub = [sub for sub in peer.held if T.parse(sub.dws)["address"] & 0xFFFFF == 0x2000 + 0x100 * number][0]
        peer.answer(sub, at=raw.done_cycle + offset)
        await env.wait_for(lambda: answers.complete(raw), slack + 400, "the answer to read %d" % number)
        await env.cycles(40)
        seen = answers.of(raw)
        check_completion_set(env, raw, seen, "completion %d cycles after the read" % offset)
        won = T.parse(seen[0].dws)["status"] == T.CPL_SC
        outcomes.append((offset, won))
        env.log.info("completion %d cycles after read %d: %s", offset, number, "data" if won else "timeout")

    tasks = []
    for number, offset in enumerate(offsets):
        tasks.append(cocotb.start_soon(one_read(number, offset)))
        await env.cycles(900)
    for task in tasks:
        await task
    wins = [offset for offset, won in outcomes if won]
    losses = [offset for offset, won in outcomes if not won]
    env.log.info("MEASURED completion against timeout: last win %s cycles, first loss %s cycles after the read "
                 "(entry runs out %d to %d cycles after its stamp)", max(wins) if wins else None,
                 min(losses) if losses else None, earliest, latest)
    env.check(wins and losses, "the completions never met the timeout (wins %s, losses %s)" % (wins, losses))
    late_wins = [offset for offset in wins if offset > last_win]
    env.check(not late_wins, "completions sent %s cycles after their read won, later than the answer of a timed-out "
              "entry (%d)" % (late_wins, last_win))
    peer.stop()
    await env.cycles(2 * 20 * CYCLES_PER_US)
    await finish(env)


@cocotb.test()
async def test_cancelled_tag(dut):
    """A read that times out while its sub-request waits for credits is answered, and the sub-request never leaves."""
    env = Env(dut, watchdog=100000)
    timeout_us = 10
    await contain_setup(env, timeout_us=timeout_us, quarantine_us=20)
    answers = Answers(env, env.a)
    peer = HeldPeer(env, env.b, hold=lambda raw: False)
    ids = RequestIds()

    # Withhold non-posted credits on b until the first read has timed out
    env.b.tx.mode[2] = "starve"
    env.b.tx.release(2)
    env.b.tx.limit[2] = env.b.tx.consumed[2]
    first = env.a.inject(window_read(0, 0x3000, 256, ids))
    await env.wait_for(lambda: answers.complete(first), timeout_us * CYCLES_PER_US + 2 * ANSWER_SLACK_CYCLES,
                       "the timeout answer of the first read")
    early, late = timeout_margins(env, answers, [first], timeout_us)
    env.log.info("first read answered %d cycles after its timeout", early)
    check_answer(env, answers, first, failed_read_answer(T.parse(first.dws)["address"], 64, 0xF, 0xF, 512, 256, {0},
                                                         False), "timed out while queued")
    second = env.a.inject(window_read(0, 0x5000, 256, ids))
    await env.cycles(400)

    # Release the credits; only the second read may reach b
    env.b.tx.limit[2] = (env.b.tx.consumed[2] + env.b.tx_fc_init[2]) % 256
    env.b.tx.mode[2] = "free"
    await env.quiesce()
    addresses = [xlat_offset(address) for address in peer.addresses()]
    env.log.info("sub-requests seen on b at offsets %s", [hex(address) for address in addresses])
    env.check(0x3000 not in addresses, "the timed-out read's sub-request left on b")
    env.check(0x5000 in addresses, "the second read's sub-request never left on b")
    check_completion_set(env, second, answers.of(second), "second read")
    env.check(T.parse(answers.of(second)[0].dws)["status"] == T.CPL_SC, "the second read got no data")
    peer.stop()
    await finish(env)


@cocotb.test()
async def test_orphan_quarantine(dut):
    """Completer-abort mode: a two-step read times out, a new read takes another tag, a late answer is unexpected."""
    env = Env(dut, watchdog=100000)
    timeout_us, quarantine_us = 10, 20
    await contain_setup(env, timeout_us=timeout_us, quarantine_us=quarantine_us, mode=0)
    answers = Answers(env, env.a)
    old_offset = 0x6000
    peer = HeldPeer(env, env.b, hold=lambda raw: xlat_offset(T.parse(raw.dws)["address"]) in (old_offset,
                                                                                           old_offset + 0x100))
    ids = RequestIds()
    old = env.a.inject(window_read(0, old_offset, 512, ids))
    await env.wait_for(lambda: len(peer.held) == 2, 400, "both sub-requests on b")
    old_tags = [T.parse(raw.dws)["tag"] for raw in peer.held]
    await env.wait_for(lambda: answers.complete(old), timeout_us * CYCLES_PER_US + 2 * ANSWER_SLACK_CYCLES,
                       "the timeout answer")
    check_answer(env, answers, old, failed_read_answer(T.parse(old.dws)["address"], 128, 0xF, 0xF, 512, 256, {0, 1},
                                                       False), "timed out")

    # A new read must not get a quarantined tag, and the late answer is unexpected
    new = env.a.inject(window_read(0, 0x7000, 256, ids))
    await env.wait_for(lambda: answers.complete(new), 2000, "the new read's answer")
    new_tag = [T.parse(raw.dws)["tag"] for raw in peer.seen if xlat_offset(T.parse(raw.dws)["address"]) == 0x7000]
    env.log.info("old read used tags %s, new read tag %s", old_tags, new_tag)
    env.check(new_tag and new_tag[0] not in old_tags, "the new read took quarantined tag %s" % new_tag)
    check_completion_set(env, new, answers.of(new), "new read")

    # Answer once the sweep has visited every old tag, because an orphan it has not reached yet takes its completion
    await env.cycles(HANDOVER_CYCLES)
    before = env.model.counters[1][EVT_CPL_UNEXP]
    peer.answer(peer.held[1])
    await env.quiesce()
    env.check(env.model.counters[1][EVT_CPL_UNEXP] == before + 1, "the model did not take the late answer as "
              "unexpected")
    env.check(await counter_raw(env, 1, EVT_CPL_UNEXP) == before + 1, "CPL_UNEXP of side b did not count the late "
              "answer to the quarantined tag")
    seen = await occupancy(env, 0)
    env.log.info("A2B occupancy with the old tags in quarantine: %r", seen)
    env.check(seen.tags_quarantined == 2, "A2B occupancy %r, expected the two old tags in quarantine" % seen)
    await env.cycles(2 * quarantine_us * CYCLES_PER_US + 200)
    await check_idle_occupancy(env, what="after two quarantine periods")
    peer.stop()
    await finish(env)


# Hot reset during a split read

@cocotb.test()
async def test_hot_reset_split_read(dut):
    """Peer hot reset while a 4 KiB read has half its completions back, in both completion modes."""
    env = Env(dut, watchdog=150000)
    await contain_setup(env)
    answers = Answers(env, env.a)
    ids = RequestIds()
    for phase, all_ones in enumerate((False, True)):
        await program_timeouts(env, mode=3 if all_ones else 0)
        peer = HeldPeer(env, env.b)
        raw = env.a.inject(window_read(0, 0x10000 * (phase + 1), 4096, ids))
        await env.wait_for(lambda: len(peer.held) == 16, 1000, "16 sub-requests on b")
        ordered = sorted(peer.held, key=lambda item: T.parse(item.dws)["address"])
        for item in ordered[:8]:
            peer.answer(item)
        expected = failed_read_answer(T.parse(raw.dws)["address"], 1024, 0xF, 0xF, 512, 256, set(range(8, 16)),
                                      all_ones)
        await env.wait_for(lambda: len(answers.of(raw)) >= 8, 2000, "the first half of the read on a")
        await take_down(env, 1, hot=True)
        peer.stop()
        await env.wait_for(lambda: answers.complete(raw), FLUSH_TARGET_CYCLES + 200, "the rest of the answer")
        await env.cycles(100)
        check_answer(env, answers, raw, expected, "hot reset in mid-read (%s mode)" % (
            "all-ones" if all_ones else "completer-abort"))
        check_completion_set(env, raw, answers.of(raw), "hot reset in mid-read")
        await relink(env, 1, mps=256, mrrs=512)
    await check_idle_occupancy(env)
    await finish(env)


# Orphans

@cocotb.test()
async def test_orphan_completions(dut):
    """Reads from b whose requester went down are answered by a: checked and dropped without error (R19)."""
    env = Env(dut, watchdog=150000)
    timeout_us = 20
    await contain_setup(env, timeout_us=timeout_us, quarantine_us=20)
    board = env.scoreboard
    answers = Answers(env, env.b)
    peer = HeldPeer(env, env.a)
    ids = RequestIds()
    old = [env.b.inject(window_read(1, 0x1000 * (number % 128) + 0x100 * (number % 8), 128, ids, window=4))
           for number in range(TAGS)]
    await env.wait_for(lambda: len(peer.held) == TAGS, 8000, "256 sub-requests held on a")
    seen = await occupancy(env, 1)
    env.check(seen.tags_busy == TAGS, "B2A occupancy with 256 reads outstanding: %r" % seen)

    # The requester's side goes down, then its completions arrive
    await take_down(env, 1, hot=False)
    await env.cycles(200)
    env.check(not any(answers.of(raw) for raw in old), "a read of the down side was answered on b")
    peer.answer_all()
    await env.wait_for(lambda: not env.model.reads.busy() and not peer.due, 8000, "every orphan to be answered")
    await env.cycles(100)
    seen = await occupancy(env, 1)
    env.log.info("B2A occupancy after the orphan completions: %r", seen)
    env.check(seen.fields() == (0, 0, 0, 0, 0), "B2A occupancy after every orphan got its last byte: %r" % seen)
    unexpected = await counter_raw(env, 0, EVT_CPL_UNEXP)
    env.check(unexpected == 0, "CPL_UNEXP of side a counted %d orphan completions" % unexpected)
    status = await config_read(env, 0, AER_UNCOR_STATUS)
    env.check(status == 0, "AER Uncorrectable Error Status of a is %#x after the orphan completions" % status)

    # New reads from b are answered well before their timeout
    await relink(env, 1, mps=256, mrrs=512)
    peer.hold = lambda raw: False
    fresh = [env.b.inject(window_read(1, 0x1000 * (number % 128) + 0x100 * (number % 8), 128, ids, window=4))
             for number in range(TAGS)]
    await wait_answers(env, answers, fresh, 8000, "the answers to the new reads")
    slowest = max(min(cpl.first_beat_cycle for cpl in answers.of(raw)) - raw.done_cycle for raw in fresh)
    env.log.info("MEASURED new reads after the orphans: slowest answered %d cycles after its arrival "
                 "(timeout %d cycles)", slowest, timeout_us * CYCLES_PER_US)
    env.check(slowest < timeout_us * CYCLES_PER_US // 2, "a new read took %d cycles, not well before its "
              "timeout" % slowest)
    for raw in fresh:
        check_completion_set(env, raw, answers.of(raw), "new read")
    env.check(not board.tags[0] or all(sub.read.finished for sub in board.tags[0].values()),
              "sub-requests still outstanding on a")
    peer.stop()
    await check_idle_occupancy(env)
    await finish(env)


@cocotb.test()
async def test_originator_down_timeout(dut):
    """An orphan whose completion never comes times out into quarantine, and its late completion is unexpected."""
    env = Env(dut, watchdog=100000)
    timeout_us, quarantine_us = 10, 10
    await contain_setup(env, timeout_us=timeout_us, quarantine_us=quarantine_us)
    peer = HeldPeer(env, env.a)
    ids = RequestIds()
    lost = env.b.inject(window_read(1, 0x3000, 256, ids, window=4))
    await env.wait_for(lambda: len(peer.held) == 1, 400, "the sub-request on a")
    await take_down(env, 1, hot=False)
    await env.cycles(timeout_us * CYCLES_PER_US + 2 * ANSWER_SLACK_CYCLES)
    env.model.reads.busy()
    seen = await occupancy(env, 1)
    env.log.info("B2A occupancy after the orphan's timeout: %r", seen)
    env.check((seen.tags_busy, seen.tags_quarantined) == (1, 1), "B2A occupancy %r, expected the orphan in "
              "quarantine" % seen)
    timeouts = await counter_raw(env, 0, EVT_CPL_TIMEOUT)
    env.log.info("CPL_TIMEOUT of side a after the orphan timed out: %d", timeouts)
    before = env.model.counters[0][EVT_CPL_UNEXP]
    peer.answer(peer.held[0])
    await env.cycles(200)
    env.check(await counter_raw(env, 0, EVT_CPL_UNEXP) == before + 1, "the late orphan completion was not counted "
              "as unexpected on a")
    await env.cycles(2 * quarantine_us * CYCLES_PER_US)
    seen = await occupancy(env, 1)
    env.check(seen.fields() == (0, 0, 0, 0, 0), "B2A occupancy %r two quarantine periods later" % seen)
    await relink(env, 1, mps=256, mrrs=512)
    peer.stop()
    await finish(env)


# Link events under random traffic

class Traffic:
    """Random raw reads and writes from several requester IDs, with the reads kept for the final checks."""

    def __init__(self, env, ids):
        self.env = env
        self.ids = ids
        self.reads = []

    def burst(self, count):
        env = self.env
        for number in range(count):
            for index in range(2):
                side = (env.a, env.b)[index]
                if not side.link:
                    continue
                rid, tag = self.ids.take(index, random.choice(REQUESTERS))
                raw = random_read(env, index, rid, tag, window=random.choice((2, 4)), max_bytes=1024)
                raw.side = index
                self.reads.append(side.inject(raw))
                side.inject(random_write(index, max_bytes=256, rids=REQUESTERS))


def check_reads(env, traffic, answers, downs):
    """Every accepted read ends in one completion set, unless its own side went down before the set ended."""
    checked = abandoned = 0
    for raw in traffic.reads:
        if raw.done_cycle is None:
            continue
        seen = answers[raw.side].of(raw)
        cut = [cycle for side, cycle in downs if side == raw.side and cycle >= raw.done_cycle]
        if cut:
            before = [cpl for cpl in seen if cpl.first_beat_cycle < cut[0]]
            if not completion_set_done(raw, before):
                late = [cpl for cpl in seen if cpl.first_beat_cycle >= cut[0]]
                env.check(not late, "%r got %d completions after its own side went down" % (raw, len(late)))
                abandoned += 1
                continue
        check_completion_set(env, raw, seen)
        checked += 1
    env.log.info("%d reads ended in one completion set, %d were abandoned with their requester", checked, abandoned)
    return checked


@cocotb.test()
async def test_contain_random(dut):
    """Link-downs and hot resets of both sides under random reads and writes, with the invariants at quiescence."""
    env = Env(dut, watchdog=400000)
    await contain_setup(env, timeout_us=1000, quarantine_us=10)
    env.a.cpl_delay = (0, 200)
    env.b.cpl_delay = (0, 200)
    env.a.cpl_split_rcb = 64
    env.b.cpl_split_rcb = 128
    answers = (Answers(env, env.a), Answers(env, env.b))
    traffic = Traffic(env, RequestIds())
    downs = []
    cut_off = [0, 0]
    events = [(1, False), (0, True), (0, False), (1, True), (1, False), (0, True)]
    for number, (index, hot) in enumerate(events):
        side = (env.a, env.b)[index]
        env.log.info("round %d: traffic, then %s of side %s", number + 1, "hot reset" if hot else "link-down",
                     side.name)
        traffic.burst(random.randint(30, 60))
        await env.cycles(random.randint(150, 700))
        # The specification does not say whether a write cut off on a link that goes down is counted as nullified.
        # The shim ignores the beats of the last cycles before the side is down, so any of them may be one.
        current = side.tx.current
        before = len(side.down_egress)
        down = await take_down(env, index, hot)
        # A hot reset side is down only from the cycle after the pulse, so a TLP that starts in the pulse
        # cycle still went out on the live link
        downs.append((index, down + 1 if hot else down))
        await env.cycles(random.randint(50, 400))
        boundary = [cycle for cycle in side.down_egress[before:] if cycle <= down + 2]
        if boundary or (current is not None and current.dws and T.fc_class(current.dws[0]) == T.P):
            cut_off[1 - index] += 1
        traffic.burst(random.randint(10, 20))
        await env.cycles(FLUSH_TARGET_CYCLES)
        await relink(env, index, mps=256, mrrs=512)
        await env.quiesce(max_cycles=30000)
        env.log.info("round %d done: PEER_DROP a %d b %d", number + 1, env.model.counters[0][EVT_PEER_DROP],
                     env.model.counters[1][EVT_PEER_DROP])

    # Final traffic without events, then the invariants
    traffic.burst(40)
    await env.quiesce(max_cycles=30000)
    check_reads(env, traffic, answers, downs)
    await check_idle_occupancy(env)
    for index in range(2):
        seen = await counter_raw(env, index, EVT_TX_NULLIFIED)
        predicted = env.model.counters[index][EVT_TX_NULLIFIED]
        env.log.info("side %s: TX_NULLIFIED %d, %d predicted and %d writes cut off by a link-down", "ab"[index], seen,
                     predicted, cut_off[index])
        if predicted < seen <= predicted + cut_off[index]:
            env.model.counters[index][EVT_TX_NULLIFIED] = seen
    await finish(env)
