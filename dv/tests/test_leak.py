# Errors in stored read records and the tags, credits and space behind them

import cocotb

from tb import tlp as T
from tb.bringup import config_read, finish, program_ids, read_counters, read_raw
from tb.contain import check_completion_set, check_idle_occupancy, counter_raw, occupancy
from tb.env import Env
from tb.model import CAP_AER, EVENT_NAMES, EVT_ECC_COR, EVT_ECC_UNCOR, EVT_HDR_PARITY
from tb.parity import (ReadCorrupter, SubRequestCorrupter, expect_dropped_subs, expect_lost_read, find_np_queue,
                       find_read_queue, open_read, rq_address_bit, rq_check_bit, rq_header_bit, NP_TAG_COPY_LSB,
                       NP_TAG_LSB)
from test_read_cases import (Read, check_read, check_subs, expected_pieces, read_setup, wait_reads,
                             CPL_TIMEOUT_US)

TAGS = 256
CYCLES_PER_US = 400
HOLD_BASE = 0x80_0000
TARGET_TAG_BIT = 3
NPH = 2
EARLY_READS = 8
APB_ERR_LAST = 0x214
APB_SIDE_STRIDE = 0x100
AER_UNCOR_STATUS = CAP_AER + 0x04
AER_COR_STATUS = CAP_AER + 0x10
AER_UNCORRECTABLE_INTERNAL = 22
AER_CORRECTED_INTERNAL = 14
MPS = 256
MRRS = 512


async def hold_every_tag(env, tags, peer, index):
    """Send one-DW reads that the peer keeps unanswered until every tag of the direction is taken."""
    side = (env.a, env.b)[index]
    holders = [Read(env, tags, 4, HOLD_BASE + 0x40 * number, 1, index=index) for number in range(TAGS)]
    for read in holders:
        side.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == TAGS, 6000, "every tag held by an unanswered read")
    env.log.info("all %d tags of side %s's reads are held", TAGS, side.name)
    return holders


async def check_tags_free(env, tags, peer, requester, index):
    """256 one-DW reads held unanswered must take 256 distinct tags, which only a tracker with no leak can give."""
    side = (env.a, env.b)[index]
    auto, peer.auto = peer.auto, False
    before = len(peer.requests)
    reads = await hold_every_tag(env, tags, peer, index)
    used = {T.parse(raw.dws)["tag"] for raw in peer.requests[before:]}
    env.check(len(used) == TAGS, "side %s: %d reads held only %d distinct tags" % (side.name, TAGS, len(used)))
    peer.answer_all()
    peer.auto = auto
    await wait_reads(env, requester, reads, [1] * len(reads))


async def queued_read_error(dut, index, mode, positions, corrected):
    """A read waiting for tags has bits of its stored record flipped."""
    env = Env(dut, watchdog=300000)
    tags, peer, requester = await read_setup(env, mps=MPS, mode=mode, auto=False, index=index)
    side = (env.a, env.b)[index]
    ram = find_read_queue(env, index)
    holders = await hold_every_tag(env, tags, peer, index)

    # Queue a good read, the read to corrupt and another good read behind the held tags
    first = Read(env, tags, 2, 0x1_0000, 64, index=index)
    target = Read(env, tags, 2, 0x2_0100, 64, index=index)
    last = Read(env, tags, 2, 0x3_0040, 128, index=index)
    side.inject(first.raw)
    corrupter = ReadCorrupter(env, ram, target.raw, positions)
    task = cocotb.start_soon(corrupter.run(600))
    side.inject(target.raw)
    side.inject(last.raw)
    done = await task
    env.check(done is not None, "%r was never written into %s" % (target, ram._path))
    good = [first, last]
    if corrected:
        env.model.event(index, EVT_ECC_COR)
        good.append(target)
    else:
        expect_lost_read(env, target.raw, EVT_ECC_UNCOR, logged=False)

    # Release the held tags so the queued reads take theirs
    await env.cycles(50)
    env.log.info("answering the %d held reads", len(holders))
    peer.answer_all()
    peer.auto = True
    await wait_reads(env, requester, holders + good, [1] * (len(holders) + len(good)), 8000)
    await env.quiesce(max_cycles=8000)
    env.check(corrupter.read_after_write(), "read queue word %d was never read after the flip, so the case was "
              "missed" % done[1])
    corrupter.close()
    for read in good:
        check_subs(env, peer, read, MRRS)
        check_read(env, requester, read, expected_pieces(env, read, MRRS, MPS))

    # Wait past the timeout, in case the bridge answers the discarded read late
    if not corrected:
        await env.cycles((CPL_TIMEOUT_US + 3) * CYCLES_PER_US)
        env.check(not requester.of(target), "side %s: the discarded read got completions %s" % (
            side.name, requester.of(target)))
        env.check(not peer.for_read(target), "side %s: the discarded read left as %s" % (
            side.name, peer.for_read(target)))

    # Count, AER status and occupancy on the ingress side
    event = EVT_ECC_COR if corrected else EVT_ECC_UNCOR
    for code in (EVT_ECC_COR, EVT_ECC_UNCOR, EVT_HDR_PARITY):
        seen = await counter_raw(env, index, code)
        want = int(code == event)
        env.check(seen == want, "side %s: %s reads %d, expected %d" % (side.name, EVENT_NAMES[code], seen, want))
    if corrected:
        status = await config_read(env, index, AER_COR_STATUS)
        env.check(status >> AER_CORRECTED_INTERNAL & 1, "side %s: AER correctable status %#x without Corrected "
                  "Internal Error" % (side.name, status))
    else:
        status = await config_read(env, index, AER_UNCOR_STATUS)
        env.check(status >> AER_UNCORRECTABLE_INTERNAL & 1, "side %s: AER uncorrectable status %#x without "
                  "Uncorrectable Internal Error" % (side.name, status))
    await check_idle_occupancy(env, what="after the flip")
    await finish(env)


@cocotb.test()
async def test_parity_queued_read_a2b(dut):
    """A read from a waiting for tags with one tag bit flipped is corrected and completes."""
    await queued_read_error(dut, 0, 0, [rq_header_bit(1, 8 + TARGET_TAG_BIT)], corrected=True)


@cocotb.test()
async def test_parity_queued_read_b2a(dut):
    """A read from b waiting for tags with one flip in each of two code words is corrected and completes."""
    await queued_read_error(dut, 1, 1, [rq_address_bit(40), rq_check_bit(3, 2)], corrected=True)


@cocotb.test()
async def test_uncorrectable_queued_read_a2b(dut):
    """A read from a waiting for tags with two tag bits flipped is discarded and left to its timeout."""
    await queued_read_error(dut, 0, 0, [rq_header_bit(1, 8 + TARGET_TAG_BIT), rq_header_bit(1, 9 + TARGET_TAG_BIT)],
                            corrected=False)


@cocotb.test()
async def test_uncorrectable_queued_read_b2a(dut):
    """A read from b waiting for tags with a data and a check bit of the short code word flipped is discarded."""
    await queued_read_error(dut, 1, 1, [rq_header_bit(3, 4), rq_check_bit(3, 2)], corrected=False)


class NonPostedHold:
    """Withholds the NPH credits of one egress side and grants them back one count at a time."""

    def __init__(self, env, egress):
        self.side = (env.a, env.b)[egress]
        self.tx = self.side.tx
        self.tx.mode[NPH] = "starve"
        self.tx.release(NPH)
        self.tx.limit[NPH] = self.tx.consumed[NPH]

    def grant(self, count):
        self.tx.limit[NPH] = (self.tx.limit[NPH] + count) % 256

    def free(self):
        self.tx.mode[NPH] = "free"
        self.tx.release(NPH)
        self.tx.limit[NPH] = (self.tx.consumed[NPH] + self.side.tx_fc_init[NPH]) % 256


def aliasing_flip(departed):
    """Mask for a tag bit of DW1 that turns the record's tag into the tag of a sub-request already on the link.

    A bridge that took the tag from the failed DW1 would then fail that other read, which the test sees.
    """
    def choose(tag):
        for bit in range(8):
            if tag ^ (1 << bit) in departed:
                return 1 << (NP_TAG_LSB + bit)
        return 1 << (NP_TAG_LSB + TARGET_TAG_BIT)
    return choose


def address_flip(bit):
    """Mask for one bit of header DW2, so DW1 and its tag stay good."""
    return lambda tag: 1 << (64 + bit)


def double_flip(tag):
    """Mask for a tag bit in DW1 and the same bit in the tag copy, so neither can be trusted."""
    return (1 << (NP_TAG_LSB + TARGET_TAG_BIT)) | (1 << (NP_TAG_COPY_LSB + TARGET_TAG_BIT))


async def last_log_code(env, index):
    value, _ = await read_raw(env, APB_ERR_LAST + APB_SIDE_STRIDE * index)
    return value


async def corrupt_queued(env, peer, ram, index, target, corrupt, behind, choose, answered=True):
    """Queue sub-requests behind two others with NPH withheld, corrupt one of target's, and release one credit
    for each sub-request that must leave.

    corrupt lists the numbers of target's sub-requests to corrupt (one flip each, the same choice).
    """
    egress = 1 - index
    side = (env.a, env.b)[index]
    hold = NonPostedHold(env, egress)
    before = len(peer.requests)

    # Two sub-requests fill the register stage, so the next ones wait in the RAM
    fillers = [Read(env, target.tags, 4, 0x20_0000 + 0x1000 * target.case + 0x40 * number, 1, index=index)
               for number in range(2)]
    for read in fillers:
        side.inject(read.raw)
    await env.cycles(40)

    side.inject(target.raw)
    await env.wait_for(lambda: open_read(env, target.raw) is not None, 400, "the model to take %r" % target)
    model_read = open_read(env, target.raw)
    subs = [model_read.subs[number] for number in corrupt]
    corrupters = []
    for sub in subs:
        corrupter = SubRequestCorrupter(env, ram, sub, choose)
        corrupters.append((corrupter, cocotb.start_soon(corrupter.run(600))))
    for read in behind:
        side.inject(read.raw)
    await env.wait_for(lambda: all(open_read(env, read.raw) for read in behind), 400, "the model to take the reads "
                       "behind")
    for corrupter, task in corrupters:
        env.check(await task is not None, "%r was never written into %s, so the case was not reached" % (
            corrupter.sub, ram._path))
    expect_dropped_subs(env, subs, answered)

    # Grant exactly the NPH credits of the sub-requests that must leave
    # In completer-abort mode the later steps of the read are cancelled, but one may already be leaving.
    optional = 0
    if answered and not env.model.cpl_mode >> index & 1:
        optional = len(model_read.subs) - min(corrupt) - len(corrupt)
    required = len(fillers) + len(model_read.subs) - len(subs) - optional
    required += sum(len(open_read(env, read.raw).subs) for read in behind)
    env.log.info("granting NPH credits for %d sub-requests that must leave and %d that may", required, optional)
    hold.grant(required + optional)
    await env.wait_for(lambda: len(peer.requests) - before >= required, 2000,
                       "%d sub-requests on side %s with exactly their NPH credits granted" % (required, "ab"[egress]))
    await env.cycles(200)
    for corrupter, _ in corrupters:
        env.check(corrupter.read_after_write(), "queue word %d was never read after the flip, so the case was "
                  "missed" % corrupter.done[1])
        corrupter.close()
    hold.free()
    return fillers, model_read


class Target(Read):
    def __init__(self, env, tags, case, window, offset, length_dw, index):
        super().__init__(env, tags, window, offset, length_dw, index=index)
        self.tags = tags
        self.case = case


async def sub_request_parity(dut, index, mode):
    """Read sub-requests of one direction fail header parity in the egress non-posted queue."""
    env = Env(dut, watchdog=300000)
    tags, peer, requester = await read_setup(env, mps=256, mode=mode, auto=False, index=index)
    egress = 1 - index
    side = (env.a, env.b)[index]
    ram = find_np_queue(env, egress)

    # Put reads on the link whose tags a wrong tag could hit
    early = [Read(env, tags, 4, 0x10_0000 + 0x40 * number, 1, index=index) for number in range(EARLY_READS)]
    for read in early:
        side.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == EARLY_READS, 2000, "the early sub-requests on the link")
    departed = {T.parse(raw.dws)["tag"] for raw in peer.waiting}
    env.log.info("tags on the link: %s", sorted(departed))

    cases = []

    env.log.info("case 1: tag bit of DW1 flipped in a one-step read, tag taken from the copy")
    target = Target(env, tags, 1, 4, 0x30_0100, 64, index)
    behind = [Read(env, tags, 4, 0x30_2000, 16, index=index)]
    fillers, model_read = await corrupt_queued(env, peer, ram, index, target, [0], behind, aliasing_flip(departed))
    cases.append((target, fillers + behind, model_read))
    code = await last_log_code(env, index)
    env.check(code >> 31 and code & 0xF == EVT_HDR_PARITY, "side %s: ERR_LAST reads %#010x after the discard, "
              "expected a valid HDR_PARITY entry" % (side.name, code))

    env.log.info("case 2: address bit of DW2 flipped in the first step of a two-step read, tag taken from DW1")
    target = Target(env, tags, 2, 2, 0x8_0000, 128, index)
    behind = [Read(env, tags, 2, 0x8_4000, 8, index=index)]
    fillers, model_read = await corrupt_queued(env, peer, ram, index, target, [0], behind, address_flip(12))
    cases.append((target, fillers + behind, model_read))

    env.log.info("case 3: tag bit of DW1 flipped in the second step of a two-step read")
    target = Target(env, tags, 3, 2, 0x9_0000, 128, index)
    fillers, model_read = await corrupt_queued(env, peer, ram, index, target, [1], [], aliasing_flip(departed))
    cases.append((target, fillers, model_read))

    # Answer everything on the link and check each read's completion set
    env.log.info("answering %d held sub-requests", len(peer.waiting))
    peer.answer_all()
    peer.auto = True
    await env.quiesce(max_cycles=8000)
    for target, others, model_read in cases:
        check_completion_set(env, target.raw, requester.of(target), "read with a discarded sub-request")
        env.check(model_read.finished, "model: %r never finished" % target)
        for read in others:
            check_completion_set(env, read.raw, requester.of(read), "read queued next to the discarded one")
    for read in early:
        check_completion_set(env, read.raw, requester.of(read), "read on the link during the discards")

    # Count, log and AER on the ingress side, then no tag, slot or credit left behind
    await read_counters(env)
    await config_read(env, index, AER_UNCOR_STATUS)
    await check_idle_occupancy(env, what="after the discards")
    await check_tags_free(env, tags, peer, requester, index)
    await finish(env)


@cocotb.test()
async def test_leak_a2b_abort(dut):
    """Sub-requests from a with a bad header are discarded on b and their reads end in completer aborts."""
    await sub_request_parity(dut, 0, 0)


@cocotb.test()
async def test_leak_a2b_all_ones(dut):
    """Sub-requests from a with a bad header are discarded on b and answered with all-ones data."""
    await sub_request_parity(dut, 0, 1)


@cocotb.test()
async def test_leak_b2a_abort(dut):
    """Sub-requests from b with a bad header are discarded on a and their reads end in completer aborts."""
    await sub_request_parity(dut, 1, 0)


@cocotb.test()
async def test_leak_b2a_all_ones(dut):
    """Sub-requests from b with a bad header are discarded on a and answered with all-ones data."""
    await sub_request_parity(dut, 1, 2)


@cocotb.test()
async def test_leak_double_fault(dut):
    """A sub-request whose DW1 and tag copy both fail parity is answered at its timeout and keeps its tag."""
    env = Env(dut, watchdog=300000)
    tags, peer, requester = await read_setup(env, mps=256, mode=0, auto=True, index=0)
    ram = find_np_queue(env, 1)
    target = Target(env, tags, 1, 4, 0x30_0100, 64, 0)
    behind = [Read(env, tags, 4, 0x30_2000, 16)]
    fillers, model_read = await corrupt_queued(env, peer, ram, 0, target, [0], behind, double_flip,
                                               answered=False)

    # The tracker learns nothing, so only the timeout answers the read
    await env.wait_for(lambda: requester.of(target), (CPL_TIMEOUT_US + 3) * CYCLES_PER_US,
                       "the timeout answer of %r" % target)
    answered = requester.of(target)[0].first_beat_cycle - target.raw.done_cycle
    env.log.info("read with the unknown tag answered %d cycles after it arrived", answered)
    await env.quiesce(max_cycles=8000)
    check_completion_set(env, target.raw, requester.of(target), "read whose tag is unknown")
    for read in fillers + behind:
        check_completion_set(env, read.raw, requester.of(read), "read queued next to the discarded one")
    await read_counters(env)

    # The tag and its slot stay in use until rst_n
    seen = await occupancy(env, 0)
    env.log.info("A2B occupancy after the timeout: %r", seen)
    env.check(seen.fields() == (1, 0, 0, 0, 0), "A2B occupancy %r, expected the one tag of the unknown sub-request "
              "in use and nothing else" % seen)
    await env.next_cycle()
    await env.reset()
    await program_ids(env)
    seen = await occupancy(env, 0)
    env.check(seen.fields() == (0, 0, 0, 0, 0), "A2B occupancy %r after rst_n, expected 0" % seen)
    env.finish()
