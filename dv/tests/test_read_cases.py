# Forwarded read tests

import random

import cocotb

from tb import tlp as T
from tb.bringup import (bring_up, config_read, config_write, read_counters, read_raw, finish, set_device_control,
                        attach_memory, host_bytes, ALLOWED_RIDS, BAR2_BASE, BAR4_BASE, XLAT2, XLAT4)
from tb.ecc import _walk, stored_word, corrupt_stored
from tb.env import Env
from tb.model import EVT_CPL_UNEXP, EVT_ECC_COR, EVT_ECC_UNCOR, CAP_EXP, CAP_AER
from tb.readmodel import byte_range, sub_requests, read_pieces

CPL_TIMEOUT_US = 10
QUARANTINE_US = 20
PEER_ID = 0x0300
OTHER_PEER_ID = 0x0408
FIRST_RAW_TAG = 0x40
TAGS = 256
ALL_ONES = 0xFFFFFFFF
EP_BIT = 1 << 14
CLOCK_NS = 2.5

# APB registers
APB_CPL_TIMEOUT = 0x100
APB_QUARANTINE = 0x104
APB_CPL_MODE = 0x108
APB_ERR_LAST = 0x214
APB_COUNTER = 0x280
SIDE_STRIDE = 0x100

WINDOWS = ({2: (BAR2_BASE[0], XLAT2[0]), 4: (BAR4_BASE[0], XLAT4[0])},
           {2: (BAR2_BASE[1], XLAT2[1]), 4: (BAR4_BASE[1], XLAT4[1])})


def size_code(size):
    return {128: 0, 256: 1, 512: 2}[size]


def peer_data(address):
    """DW that side b's memory holds at a DW address, the same for both windows."""
    return ((((address & 0xFFFFFC) >> 2) * 0x9E3779B1) + 0x3C5A) & 0xFFFFFFFF


def read_request(address, length_dw, first_be, last_be, rid, tag, tc=0, attr=0):
    four_dw = address >= 1 << 32
    fmt = T.FMT_4DW if four_dw else T.FMT_3DW
    header = [T.dw0(fmt, T.TYPE_MEM, length_dw & 0x3FF, tc, attr, tag_hi=tag),
              (rid << 16) | ((tag & 0xFF) << 8) | (last_be << 4) | first_be]
    if four_dw:
        header += [address >> 32, address & 0xFFFFFFFC]
    else:
        header += [address & 0xFFFFFFFC]
    return T.RawTlp(header)


class TagSource:
    """Requester ID and tag pairs for raw reads, clear of the root complex's own tags."""

    def __init__(self):
        self.pairs = [(rid, tag) for tag in range(FIRST_RAW_TAG, 0x100) for rid in ALLOWED_RIDS]
        self.next = 0

    def take(self):
        pair = self.pairs[self.next % len(self.pairs)]
        self.next += 1
        return pair


class Read:
    """One read through a direct window of side index (a by default), with what that side must get back."""

    def __init__(self, env, tags, window, offset, length_dw, first_be=0xF, last_be=None, tc=0, attr=0, index=0):
        base, xlat = WINDOWS[index][window]
        self.index = index
        self.side = (env.a, env.b)[index]
        if last_be is None:
            last_be = 0 if length_dw == 1 else 0xF
        self.env = env
        self.offset = offset
        self.address = base + offset
        self.egress = xlat | offset
        self.length_dw = length_dw
        self.first_be = first_be
        self.last_be = last_be
        self.rid, self.tag = tags.take()
        self.tc = tc
        self.attr = attr
        self.raw = read_request(self.address, length_dw, first_be, last_be, self.rid, self.tag, tc, attr)
        self.first_byte, self.byte_count = byte_range(self.egress, length_dw, first_be, last_be)

    @property
    def end(self):
        return self.first_byte + self.byte_count

    def byte_mask(self, address, low, high):
        """Bits of the DW at address that carry enabled bytes of this read between low and high."""
        first_dw = self.egress & ~3
        length = self.length_dw or 1024
        position = (address - first_dw) // 4
        if length == 1 and self.first_be == 0:
            return 0
        be = self.first_be if position == 0 else (self.last_be if position == length - 1 else 0xF)
        return sum(0xFF << (24 - 8 * byte) for byte in range(4)
                   if be >> byte & 1 and low <= address + byte < high)

    def plan(self, mrrs, mps):
        return read_pieces(self.egress, self.length_dw, self.first_be, self.last_be, mrrs, mps)

    def __repr__(self):
        return "read of %d DW at %#x (rid %#06x tag %#x)" % (self.length_dw or 1024, self.address, self.rid, self.tag)


class Peer:
    """Completer behind one side, answering every read sub-request that leaves there by hand."""

    def __init__(self, env, side, auto=True, split=256, completer=PEER_ID):
        self.env = env
        self.side = side
        self.auto = auto
        self.split = split
        self.completer = completer
        self.requests = []
        self.waiting = []
        self.reorder = False
        side.egress_filter = self.capture

    def capture(self, raw):
        if raw.nullify or raw.type != T.TYPE_MEM or raw.has_data:
            return False
        raw.seen_cycle = self.env.cycle
        self.requests.append(raw)
        if self.auto:
            self.answer(raw)
        else:
            self.waiting.append(raw)
        return True

    def answer(self, request, **options):
        sent = []
        for cpl in completions_for(request, options.pop("split", self.split), options.pop("completer", self.completer),
                                   **options):
            sent.append(self.side.inject(cpl))
        return sent

    def take(self, address):
        """Remove and return the waiting sub-request for an egress address."""
        for request in self.waiting:
            if T.parse(request.dws)["address"] == address & ~3:
                self.waiting.remove(request)
                return request
        return None

    def answer_all(self):
        pending, self.waiting = self.waiting, []
        if self.reorder:
            random.shuffle(pending)
        for request in pending:
            self.answer(request)

    def for_read(self, read):
        """Captured sub-requests that fall inside one read, in address order."""
        low, high = read.egress & ~3, (read.egress & ~3) + 4 * (read.length_dw or 1024)
        found = [request for request in self.requests if low <= T.parse(request.dws)["address"] < high]
        return sorted(found, key=lambda request: T.parse(request.dws)["address"])


def completion_tlp(fields, start, stop, end, completer, status=T.CPL_SC, data=peer_data, ep=False, rid=None,
                   tag=None):
    """One completion carrying bytes start to stop of a request whose bytes end at end."""
    payload = None
    if status == T.CPL_SC:
        payload = [data(address) for address in range(start & ~3, (stop + 3) & ~3, 4)]
    cpl = T.completion(completer, status, fields["rid"] if rid is None else rid,
                       fields["tag"] if tag is None else tag, (end - start) & 0xFFF, start & 0x7F, data=payload,
                       tc=fields["tc"], attr=fields["attr"] & 3)
    if ep:
        cpl.dws[0] |= EP_BIT
    cpl.span = (start, stop)
    return cpl


def completions_for(request, split, completer, status=T.CPL_SC, poison=(), data=peer_data):
    """Completions for a read sub-request, cut at multiples of split, as a completer with RCB 64 sends them."""
    fields = T.parse(request.dws)
    first, count = byte_range(fields["address"], fields["length"], fields["first_be"], fields["last_be"])
    end = first + count
    if status != T.CPL_SC:
        return [completion_tlp(fields, first, end, end, completer, status)]
    result = []
    start = first
    number = 0
    while start < end:
        stop = min(end, (start // split + 1) * split)
        result.append(completion_tlp(fields, start, stop, end, completer, ep=number in poison, data=data))
        start = stop
        number += 1
    return result


class Requester:
    """Records every completion that leaves on one side, by requester ID and tag."""

    def __init__(self, env, side):
        self.env = env
        self.seen = {}
        self.restart()
        original = side.tx.on_tlp

        def hook(raw):
            if raw.type == T.TYPE_CPL:
                fields = T.parse(raw.dws)
                self.seen.setdefault((fields["rid"], fields["tag"]), []).append(raw)
                if fields["length"] and fields["status"] == T.CPL_SC:
                    self.bytes += 4 * fields["length"]
                    if self.first_cycle is None:
                        self.first_cycle = raw.first_beat_cycle
                    self.last_cycle = raw.done_cycle
            original(raw)
        side.tx.on_tlp = hook

    def restart(self):
        self.bytes = 0
        self.first_cycle = None
        self.last_cycle = None

    def of(self, read):
        return self.seen.get((read.rid, read.tag), [])


async def read_setup(env, mps=512, mrrs=512, peer_mps=512, mode=0, auto=True, split=256, index=0):
    """Bring the bridge up with short timeouts and a hand-made completer behind the other side of index."""
    codes = [size_code(peer_mps), size_code(peer_mps)]
    codes[index] = size_code(mps)
    await bring_up(env, mps=tuple(codes))
    await set_device_control(env, index, mps=mps)
    await set_device_control(env, 1 - index, mps=peer_mps, mrrs=mrrs)
    await env.a.apb.write(APB_CPL_TIMEOUT, CPL_TIMEOUT_US)
    await env.a.apb.write(APB_QUARANTINE, QUARANTINE_US)
    await env.a.apb.write(APB_CPL_MODE, mode)
    env.log.info("reads from side %s: requester MPS %d, egress MRRS %d, peer MPS %d, CPL_MODE %d", "ab"[index], mps,
                 mrrs, peer_mps, mode)
    sides = (env.a, env.b)
    return TagSource(), Peer(env, sides[1 - index], auto=auto, split=split), Requester(env, sides[index])


def expected_pieces(env, read, mrrs, mps, failed=None, poisoned=()):
    """Completions side a must get for a read: (status, byte count, lower address, length, (data, mask), ep).

    failed maps a sub-request index to the peer's status; poisoned lists byte ranges of poisoned peer data.
    """
    subs, cut = read.plan(mrrs, mps)
    failed = failed or {}
    all_ones = env.model.cpl_mode >> read.index & 1
    result = []
    for number, piece in enumerate(cut):
        stop = cut[number + 1].first_byte if number + 1 < len(cut) else read.end
        owner = max(k for k, sub in enumerate(subs) if sub.first_byte <= piece.first_byte)
        if owner in failed and not all_ones:
            sub = subs[owner]
            remaining = read.end - sub.first_byte
            result.append((failed[owner], remaining & 0xFFF, sub.first_byte & 0x7F, 0, ([], []), False))
            break
        dws = range(piece.first_byte & ~3, (piece.first_byte & ~3) + 4 * piece.length_dw, 4)
        if owner in failed:
            data = [ALL_ONES for _ in dws]
        else:
            data = [peer_data(address) for address in dws]
        mask = [read.byte_mask(address, piece.first_byte, stop) for address in dws]
        ep = any(low < stop and piece.first_byte < high for low, high in poisoned)
        result.append((T.CPL_SC, piece.byte_count_field, piece.lower_address, piece.length_dw, (data, mask), ep))
    return result


def check_read(env, requester, read, expected):
    """Compare what side a got for one read with the expected pieces, in order."""
    seen = requester.of(read)
    env.check(len(seen) == len(expected), "%r: %d completions on side a, expected %d (%s)" % (
        read, len(seen), len(expected), ", ".join(describe(raw) for raw in seen)))
    completer = env.model.function[read.index].rid()
    for number, (raw, want) in enumerate(zip(seen, expected)):
        status, byte_count, lower_address, length, data, ep = want
        fields = T.parse(raw.dws)
        got = (fields["status"], fields["byte_count"], fields["lower_address"], fields["length"] if raw.has_data else 0,
               bool(fields["ep"]))
        env.check(got == (status, byte_count, lower_address, length, ep),
                  "%r piece %d: status %d byte count %d lower address %#x length %d ep %d, expected %s" % (
                      read, number, got[0], got[1], got[2], got[3], got[4], want[:4] + (ep,)))
        env.check(fields["cid"] == completer and fields["tc"] == read.tc and fields["attr"] & 3 == read.attr & 3,
                  "%r piece %d: completer %#06x tc %d attr %d" % (read, number, fields["cid"], fields["tc"],
                                                                    fields["attr"]))
        env.check(not raw.nullify, "%r piece %d was nullified" % (read, number))
        if not ep:
            values, mask = data
            seen_data = [value & bits for value, bits in zip(raw.payload(), mask)]
            want_data = [value & bits for value, bits in zip(values, mask)]
            env.check(seen_data == want_data, "%r piece %d data %s, expected %s" % (
                read, number, dump_dws(seen_data), dump_dws(want_data)))


def check_subs(env, peer, read, mrrs):
    """Sub-requests seen on side b for one read must follow the splitting rule."""
    subs = sub_requests(read.egress, read.length_dw, read.first_be, read.last_be, mrrs)
    seen = peer.for_read(read)
    got = []
    for raw in seen:
        fields = T.parse(raw.dws)
        got.append((fields["address"], fields["length"], fields["first_be"], fields["last_be"]))
    want = [(sub.addr, sub.length_dw, sub.first_be, sub.last_be) for sub in subs]
    env.check(got == want, "%r: sub-requests on b %s, expected %s" % (read, fmt_subs(got), fmt_subs(want)))
    tags = [T.parse(raw.dws)["tag"] for raw in seen]
    env.check(len(set(tags)) == len(tags), "%r: sub-requests share tags %s" % (read, tags))
    function = env.model.function[1 - read.index]
    for raw in seen:
        fields = T.parse(raw.dws)
        env.check(fields["rid"] == function.rid() and fields["tag"] < TAGS and fields["tc"] == read.tc,
                  "%r: sub-request %r has requester %#06x tag %#x tc %d" % (read, raw, fields["rid"], fields["tag"],
                                                                            fields["tc"]))
        env.check(raw.hdr_dw == (4 if fields["address"] >= 1 << 32 else 3),
                  "%r: sub-request %r in %d-DW format" % (read, raw, raw.hdr_dw))
    return seen


def fmt_subs(items):
    return " ".join("%#x/%d/%x/%x" % item for item in items)


def dump_dws(dws):
    return " ".join("%08x" % d for d in dws[:6]) + (" ..." if len(dws) > 6 else "")


def describe(raw):
    fields = T.parse(raw.dws)
    return "status %d bc %d la %#x len %d%s" % (fields["status"], fields["byte_count"], fields["lower_address"],
                                              fields["length"] if raw.has_data else 0, " EP" if fields["ep"] else "")


async def wait_reads(env, requester, reads, counts, max_cycles=6000):
    await env.wait_for(lambda: all(len(requester.of(read)) >= count for read, count in zip(reads, counts)),
                       max_cycles, "completions of %d reads on side a" % len(reads))


async def issue_and_check(env, peer, requester, reads, mrrs, mps, max_cycles=6000):
    """Send reads from side a, wait for every expected piece and check sub-requests and pieces."""
    for read in reads:
        read.side.inject(read.raw)
    expected = [expected_pieces(env, read, mrrs, mps) for read in reads]
    await wait_reads(env, requester, reads, [len(item) for item in expected], max_cycles)
    await env.cycles(20)
    for read, want in zip(reads, expected):
        check_subs(env, peer, read, mrrs)
        check_read(env, requester, read, want)


async def counter_value(env, index, event):
    value, _ = await read_raw(env, APB_COUNTER + SIDE_STRIDE * index + 4 * event)
    return value


async def last_log(env, index):
    values = []
    for offset in range(APB_ERR_LAST, APB_ERR_LAST + 0x14, 4):
        value, _ = await read_raw(env, offset + SIDE_STRIDE * index)
        values.append(value)
    return values


async def check_all_tags_free(env, tags, peer, requester):
    """Hold 256 one-DW reads unanswered: each takes one tag, so all 256 sub-requests leave only if no tag leaked."""
    env.log.info("checking that all %d tags are free", TAGS)
    auto, peer.auto = peer.auto, False
    before = len(peer.requests)
    reads = [Read(env, tags, 4, 0xC0_0000 + 0x40 * number, 1) for number in range(TAGS)]
    for read in reads:
        env.a.inject(read.raw)
    for _ in range(3000):
        if len(peer.requests) - before == TAGS:
            break
        await env.next_cycle()
    await env.cycles(100)
    tags_used = {T.parse(raw.dws)["tag"] for raw in peer.requests[before:]}
    missing = sorted(set(range(TAGS)) - tags_used)
    env.log.info("%d sub-requests left with %d reads unanswered", len(peer.requests) - before, TAGS)
    env.check(len(peer.requests) - before == TAGS and not missing,
              "%d sub-requests left with %d reads unanswered, so tags %s were not free (%s)" % (
                  len(peer.requests) - before, TAGS, missing[:16], env.describe_streams()))
    peer.answer_all()
    peer.auto = auto
    await wait_reads(env, requester, reads, [1] * len(reads))


# Byte enables and splitting

@cocotb.test()
async def test_read_byte_enables(dut):
    """Flush read, one-DW read with BE 0110 and a 3-DW read with partial enables (review finding R1)."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env)
    reads = [Read(env, tags, 2, 0x1004, 1, 0x0, 0x0),
             Read(env, tags, 2, 0x1104, 1, 0x6, 0x0),
             Read(env, tags, 4, 0x1200, 3, 0xC, 0x3),
             Read(env, tags, 4, 0x1308, 2, 0xA, 0x5),
             Read(env, tags, 2, 0x1400, 1, 0x9, 0x0)]
    env.log.info("sending %d reads with partial byte enables", len(reads))
    await issue_and_check(env, peer, requester, reads, 512, 512)
    for read in reads:
        fields = T.parse(requester.of(read)[0].dws)
        env.log.info("%r: byte count %d, lower address %#x", read, fields["byte_count"], fields["lower_address"])
    flush = T.parse(requester.of(reads[0])[0].dws)
    env.check(flush["byte_count"] == 1 and flush["length"] == 1, "flush read answered with %s" % flush)
    await finish(env)


@cocotb.test()
async def test_read_split(dut):
    """512-byte reads at 0h, 80h and 40h of a page take two, two and three sub-requests (review finding R11)."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env)
    reads = [Read(env, tags, 2, 0x3000 * (number + 1) + start, 128) for number, start in enumerate((0x00, 0x80, 0x40))]
    reads += [Read(env, tags, 4, 0x3_0000 + 0x1000 * number + start, 128, tc=5, attr=T.ATTR_RO | T.ATTR_NS)
              for number, start in enumerate((0x00, 0x80, 0x40))]
    await issue_and_check(env, peer, requester, reads, 512, 512)
    for read in reads:
        env.log.info("%r: %d sub-requests at %s", read, len(peer.for_read(read)),
                     [hex(T.parse(raw.dws)["address"] & 0xFFF) for raw in peer.for_read(read)])
    env.check([len(peer.for_read(read)) for read in reads[:3]] == [2, 2, 3], "sub-request counts %s" % (
        [len(peer.for_read(read)) for read in reads[:3]]))
    await finish(env)


@cocotb.test()
async def test_read_b2a(dut):
    """Partial byte enables and 512-byte reads at 0h, 80h and 40h from side b toward a."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env, mps=256, index=1)
    reads = [Read(env, tags, 2, 0x1004, 1, 0x0, 0x0, index=1),
             Read(env, tags, 4, 0x1104, 1, 0x6, 0x0, index=1),
             Read(env, tags, 4, 0x1200, 3, 0xC, 0x3, index=1)]
    reads += [Read(env, tags, 2, 0x3000 * (number + 1) + start, 128, index=1)
              for number, start in enumerate((0x00, 0x80, 0x40))]
    await issue_and_check(env, peer, requester, reads, 512, 256)
    env.check([len(peer.for_read(read)) for read in reads[3:]] == [2, 2, 3], "sub-request counts %s" % (
        [len(peer.for_read(read)) for read in reads[3:]]))
    await finish(env)


@cocotb.test()
async def test_read_rcb(dut):
    """RCB 128 and MPS 256 on side a, 512 bytes at 40h through BAR2 (review finding R18)."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env, mps=256)
    await config_write(env, 0, CAP_EXP + 0x10, 1 << 3)
    read = Read(env, tags, 2, 0x6040, 128)
    await issue_and_check(env, peer, requester, [read], 512, 256)

    # Check the boundaries of every piece
    pieces = requester.of(read)
    address = read.first_byte
    for number, raw in enumerate(pieces):
        fields = T.parse(raw.dws)
        stop = (address & ~3) + 4 * fields["length"]
        env.log.info("piece %d: %#x to %#x, byte count %d, lower address %#x", number, address, stop,
                     fields["byte_count"], fields["lower_address"])
        env.check(4 * fields["length"] <= 256, "piece %d is %d bytes long" % (number, 4 * fields["length"]))
        if number + 1 < len(pieces):
            env.check(stop % 128 == 0, "piece %d ends at %#x, off the 128-byte boundary" % (number, stop))
        address = stop
    await finish(env)


@cocotb.test()
async def test_read_mps128(dut):
    """Requester MPS 128 against 256-byte and 4 KiB reads."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env, mps=128)
    reads = [Read(env, tags, 2, 0x8000, 64), Read(env, tags, 2, 0x9000, 0), Read(env, tags, 4, 0xA0C0, 64),
             Read(env, tags, 4, 0xB010, 62, 0xE, 0x1)]
    await issue_and_check(env, peer, requester, reads, 512, 128)
    env.log.info("4 KiB read: %d sub-requests, %d pieces", len(peer.for_read(reads[1])), len(requester.of(reads[1])))
    await finish(env)


@cocotb.test()
async def test_read_mrrs128(dut):
    """Egress MRRS 128 cuts reads in 128-byte steps."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env, mrrs=128, split=128)
    reads = [Read(env, tags, 2, 0xC040, 128), Read(env, tags, 4, 0xD000, 256), Read(env, tags, 4, 0xE07C, 3, 0x8, 0x1)]
    await issue_and_check(env, peer, requester, reads, 128, 512)
    env.log.info("512 bytes at 40h: sub-requests at %s",
                 [hex(T.parse(raw.dws)["address"] & 0xFFF) for raw in peer.for_read(reads[0])])
    await finish(env)


# Completion buffer

@cocotb.test()
async def test_completion_columns(dut):
    """256 back-to-back 64-byte reads answered at once; rate above 12.8 GB/s (review finding R13)."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env)
    columns = find_completion_rams(env, "a2b")
    trace = ColumnTrace(env, columns) if columns else None

    # Send reads at a 256-byte stride
    # Only granules 0 and 1 are used, because their slot offset is then the same for any base rule.
    reads = [Read(env, tags, 4, 0x10_0000 + 0x100 * number + 0x40 * (number % 2), 16) for number in range(TAGS)]
    requester.restart()
    await issue_and_check(env, peer, requester, reads, 512, 512, max_cycles=8000)
    cycles = requester.last_cycle - requester.first_cycle + 1
    rate = requester.bytes / (cycles * CLOCK_NS)
    env.log.info("MEASURED 64-byte reads: %d completion bytes in %d cycles, %.1f GB/s (target above 12.8)",
                 requester.bytes, cycles, rate)
    env.check(rate > 12.8, "64-byte read data reached side a at %.1f GB/s, target above 12.8" % rate)

    # Check the column of every granule written
    env.check(trace is not None, "no completion buffer RAM model with an injection port was found below mkb_top, "
              "so the column placement cannot be checked")
    trace.close()
    trace.check_rotation(reads)
    await finish(env)


@cocotb.test()
async def test_two_completions_per_beat(dut):
    """128 reads of 32 bytes answered at once, two completions in most beats on side b (review finding R12)."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env, auto=False)
    reads = [Read(env, tags, 2, 0x2_0000 + 0x100 * number + 0x20 * (number % 4), 8) for number in range(128)]
    for read in reads:
        env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == len(reads), 3000, "all sub-requests on side b")

    # Count stalls and double starts on side b's receive stream
    stats = {"stalls": 0, "double": 0, "beats": 0}
    accepted = env.b.rx.accepted_beat

    def counted(cycle):
        stats["beats"] += 1
        if env.b.rx.beat[1] == 3:
            stats["double"] += 1
        accepted(cycle)
    env.b.rx.accepted_beat = counted

    def watch(cycle):
        if env.b.rx.beat is not None and not env.b.rx_idle_value:
            stats["stalls"] += 1
    env.hooks.append(watch)
    peer.reorder = True
    peer.answer_all()
    await wait_reads(env, requester, reads, [1] * len(reads))
    env.hooks.remove(watch)
    env.b.rx.accepted_beat = accepted
    env.log.info("side b took %d completion beats, %d with two starts, %d stalled cycles", stats["beats"],
                 stats["double"], stats["stalls"])
    env.check(stats["double"] >= len(reads) // 2 - 1, "only %d beats carried two completions" % stats["double"])
    env.check(stats["stalls"] == 0, "side b held back completions for %d cycles" % stats["stalls"])
    await env.cycles(20)
    for read in reads:
        check_read(env, requester, read, expected_pieces(env, read, 512, 512))
    await finish(env)


def find_completion_rams(env, direction):
    """RAM models with an injection port inside the completion buffer of one direction."""
    found = []
    _walk(env.dut, 7, found)
    paths = [ram._path for ram in found]
    # Keep the column RAMs, whose words are whole SECDED words, and leave out
    # the queue and staging RAMs of the same unit
    chosen = [ram for ram in found if "cpl" in ram._path.lower() and direction in ram._path.lower()
              and len(ram.inj_mask) % 72 == 0]
    env.log.info("RAM models with an injection port: %s", paths)
    env.log.info("completion buffer %s: %s", direction, [ram._path for ram in chosen])
    return sorted(chosen, key=lambda ram: ram._path)


def locate(env, rams, value):
    """Find the RAM, word and bit position that hold a DW, in either byte order."""
    swapped = int.from_bytes(value.to_bytes(4, "big"), "little")
    hits = []
    for ram in rams:
        depth = 1 << len(ram.inj_addr)
        for address in range(depth):
            word = stored_word(ram, address)
            if word is None:
                continue
            for position in range(len(ram.inj_mask) - 31):
                chunk = (word >> position) & 0xFFFFFFFF
                if chunk in (value, swapped):
                    hits.append((ram, address, position))
    return hits


class ColumnTrace:
    """Records which column RAM and row take each completion granule."""

    def __init__(self, env, rams):
        self.env = env
        self.rams = rams
        self.writes = []
        self.names = {}
        for ram in rams:
            ram._discover_all()
            names = {name for name, _ in ram._items()}
            self.names[ram] = (pick(names, ("we", "we_in", "wen", "write")), pick(names, ("waddr", "addr", "addr_in")),
                               pick(names, ("wdata", "wd_in", "din", "data_in")))
            env.log.info("%s signals %s, write port %s", ram._path, sorted(names), self.names[ram])
        env.hooks.append(self._sample)

    def _sample(self, cycle):
        for column, ram in enumerate(self.rams):
            enable, address, data = self.names[ram]
            if enable is None or not int(getattr(ram, enable).value):
                continue
            self.writes.append((column, getattr(ram, address).value.to_unsigned(),
                                getattr(ram, data).value.to_unsigned()))

    def close(self):
        self.env.hooks.remove(self._sample)

    def check_rotation(self, reads):
        """Granule g of slot s must sit in column (g + s) mod 4, whatever the columns are called.

        Each RAM must see one value of (granule + row) mod 4, and the RAMs together all four.
        """
        env = self.env
        env.check(all(None not in names for names in self.names.values()),
                  "no write port found on the completion buffer RAMs %s" % self.names)
        first_dw = {peer_data(read.egress & ~3): read for read in reads}
        rotation = {}
        for column, row, data in self.writes:
            width = len(getattr(self.rams[column], self.names[self.rams[column]][2]))
            for position in range(width - 31):
                read = first_dw.get((data >> position) & 0xFFFFFFFF)
                if read is not None:
                    granule = (read.egress >> 6) & 3
                    rotation.setdefault(self.rams[column]._path, set()).add((granule + row) % 4)
                    break
        env.log.info("%d column writes traced, (granule + row) mod 4 per RAM: %s", len(self.writes),
                     {path: sorted(values) for path, values in rotation.items()})
        values = set()
        for path, seen in rotation.items():
            env.check(len(seen) == 1, "%s takes granules with (granule + row) mod 4 in %s" % (path, sorted(seen)))
            values |= seen
        env.check(values == {0, 1, 2, 3}, "the first DWs of granules were found in RAMs covering rotations %s" % (
            sorted(values)))


def pick(names, choices):
    for choice in choices:
        if choice in names:
            return choice
    return None


def predicted_completions(board):
    """Completions the scoreboard still expects, in whatever queue the model placed them."""
    for value in vars(board).values():
        if not isinstance(value, list):
            continue
        for queue in value:
            items = queue if isinstance(queue, list) else [queue]
            for item in items:
                if getattr(item, "dws", None) and getattr(item, "type", None) == T.TYPE_CPL:
                    yield item


def mark_poisoned(env, read, lower_address, byte_count):
    """Hook that marks the model's prediction of one piece as poisoned as soon as it appears."""
    marked = []

    def hook(cycle):
        for item in predicted_completions(env.scoreboard):
            fields = T.parse(item.dws)
            if (fields["rid"], fields["tag"], fields["lower_address"], fields["byte_count"]) == (
                    read.rid, read.tag, lower_address, byte_count) and not getattr(item, "expect_poison", False):
                item.dws[0] |= EP_BIT
                item.expect_poison = True
                if hasattr(item, "data_mask"):
                    item.data_mask = [0] * len(item.data_mask)
                marked.append(cycle)
    env.hooks.append(hook)
    return hook, marked


async def completion_ecc(env, bits):
    tags, peer, requester = await read_setup(env, mps=256, auto=False)
    rams = find_completion_rams(env, "a2b")
    env.check(rams, "no completion buffer RAM model with an injection port was found below mkb_top")

    # Leave the first sub-request unanswered, so the second slot is stored but cannot be emitted
    read = Read(env, tags, 4, 0x20_0000, 128)
    env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == 2, 2000, "two sub-requests on side b")
    check_subs(env, peer, read, 512)
    second = peer.take(read.egress + 0x100)
    answers = peer.answer(second)
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in answers), 400, "the second answer")
    await env.cycles(30)

    # Find the second line of the second slot and corrupt it
    target = peer_data(read.egress + 0x140)
    hits = locate(env, rams, target)
    env.check(len(hits) == 1, "DW %08x of the second slot found %d times in the completion buffer" % (
        target, len(hits)))
    ram, address, position = hits[0]
    mask = (1 << 2) | (1 << 5) if bits == 2 else 1 << 3
    route = await corrupt_stored(env, ram, address, mask)
    env.log.info("flipped %d bit(s) in %s word %d (DW found at bit %d) through %s", bits, ram._path, address,
                 position, route)
    hook, marked = mark_poisoned(env, read, 0x00, 256) if bits == 2 else (None, [])

    # Release the first slot and let both pieces go
    peer.answer(peer.waiting.pop())
    await wait_reads(env, requester, [read], [2])
    await env.cycles(20)
    if hook is not None:
        env.hooks.remove(hook)
        env.log.info("model prediction of the second piece marked poisoned in cycles %s", marked)
    check_read(env, requester, read, expected_pieces(env, read, 512, 256, poisoned=[(read.egress + 0x140,
                                                                                     read.egress + 0x180)]
                                                     if bits == 2 else ()))

    # Check the error count on side b, where the completion entered
    event = EVT_ECC_UNCOR if bits == 2 else EVT_ECC_COR
    value = await counter_value(env, 1, event)
    env.log.info("side b counts %d for the %d-bit error", value, bits)
    if bits == 2:
        env.check(value == 1, "ECC_UNCOR of side b is %d, expected 1" % value)
    else:
        env.check(value >= 1, "ECC_COR of side b is %d, expected at least 1" % value)
    for number in range(value):
        env.model.event(1, event)
    await check_all_tags_free(env, tags, peer, requester)
    await finish(env)


@cocotb.test()
async def test_completion_ecc(dut):
    """Double-bit error in a stored completion line poisons its piece, never nullifies it (review finding R8)."""
    env = Env(dut, watchdog=100000)
    await completion_ecc(env, 2)


@cocotb.test()
async def test_completion_ecc_corrected(dut):
    """Single-bit error in a stored completion line is corrected and counted."""
    env = Env(dut, watchdog=100000)
    await completion_ecc(env, 1)


class LineReads:
    """Records every read of the completion buffer RAMs, as (cycle, RAM path, row)."""

    def __init__(self, env, rams):
        self.env = env
        self.rams = rams
        self.reads = []
        env.hooks.append(self._sample)

    def _sample(self, cycle):
        for ram in self.rams:
            if int(ram.ce.value) and not int(ram.we.value):
                self.reads.append((cycle, ram._path, ram.addr.value.to_unsigned()))

    def after(self, ram, row, cycle):
        return [seen for seen, path, address in self.reads if path == ram._path and address == row and seen > cycle]

    def close(self):
        self.env.hooks.remove(self._sample)


@cocotb.test()
async def test_completion_ecc_while_leaving(dut):
    """Double-bit error in the second slot of a read while the first piece is read out (review finding R8)."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env, mps=256, auto=False)
    rams = find_completion_rams(env, "a2b")
    env.check(rams, "no completion buffer RAM model with an injection port was found below mkb_top")
    trace = LineReads(env, rams)

    # Store the second slot first and find its second line
    read = Read(env, tags, 4, 0x30_0000, 128)
    env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == 2, 2000, "two sub-requests on side b")
    answers = peer.answer(peer.take(read.egress + 0x100))
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in answers), 400, "the second answer")
    await env.cycles(30)
    target = peer_data(read.egress + 0x140)
    hits = locate(env, rams, target)
    env.check(len(hits) == 1, "DW %08x of the second slot found %d times in the completion buffer" % (
        target, len(hits)))
    ram, row, position = hits[0]

    # Flip two bits as soon as the emitter reads the first slot
    answered = env.cycle
    peer.answer(peer.waiting.pop())
    await env.wait_for(lambda: any(cycle > answered and address != row for cycle, path, address in trace.reads),
                       2000, "the first read of the first slot")
    injected = env.cycle
    route = await corrupt_stored(env, ram, row, (1 << 2) | (1 << 5))
    env.log.info("first slot read out from cycle %d: flipped 2 bits of %s word %d through %s", injected, ram._path,
                 row, route)

    # Expect poison once the line is read after the flip, because that read sees the error
    def poison_if_read(cycle):
        if trace.after(ram, row, injected) and not marked:
            marked.append(cycle)
            env.hooks.append(mark_poisoned(env, read, 0x00, 256)[0])
    marked = []
    env.hooks.append(poison_if_read)
    await wait_reads(env, requester, [read], [2])
    await env.cycles(20)
    env.hooks.remove(poison_if_read)
    late = trace.after(ram, row, injected)
    trace.close()
    env.log.info("second slot line read in cycles %s, %s of them after the flip in cycle %d",
                 trace.after(ram, row, 0), len(late), injected)
    env.check(trace.after(ram, row, 0), "no read of the second slot line was seen, so the trace does not work")
    if late:
        env.cover["completion line read after a double-bit error"] += 1
    else:
        env.log.warning("every read of the corrupted line came before the flip, so only a clean piece can follow")
    poisoned = [(read.egress + 0x140, read.egress + 0x180)] if late else ()
    check_read(env, requester, read, expected_pieces(env, read, 512, 256, poisoned=poisoned))

    # Check the error count on side b
    value = await counter_value(env, 1, EVT_ECC_UNCOR)
    env.check(value == (1 if late else 0), "ECC_UNCOR of side b is %d, expected %d" % (value, 1 if late else 0))
    for number in range(value):
        env.model.event(1, EVT_ECC_UNCOR)
    await check_all_tags_free(env, tags, peer, requester)
    await finish(env)


# Unexpected completions

async def unexpected_case(env, kind):
    """Send one wrong completion for an outstanding read, check the drop, then finish the read properly."""
    tags, peer, requester = await read_setup(env, auto=False)
    length = 16 if kind == "too_many_bytes" else 64
    read = Read(env, tags, 2, 0x4_0000, length)
    env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.waiting) == 1, 2000, "the sub-request on side b")
    request = peer.waiting.pop()
    fields = T.parse(request.dws)
    start, end = read.first_byte, read.end
    proper = completions_for(request, 256, PEER_ID)
    before = await counter_value(env, 1, EVT_CPL_UNEXP)

    # Build the wrong completion and what must follow it
    follow = proper
    if kind == "no_entry":
        bad = completion_tlp(fields, start, end, end, PEER_ID, tag=(fields["tag"] + 1) % TAGS)
    elif kind == "requester_id":
        bad = completion_tlp(fields, start, end, end, PEER_ID, rid=fields["rid"] ^ 0x0100)
    elif kind == "completer_id":
        env.b.inject(completion_tlp(fields, start, start + 64, end, PEER_ID))
        bad = completion_tlp(fields, start + 64, end, end, OTHER_PEER_ID)
        follow = [completion_tlp(fields, start + 64, end, end, PEER_ID)]
    elif kind == "byte_count":
        bad = completion_tlp(fields, start, end, end, PEER_ID)
        bad.dws[1] = (bad.dws[1] & ~0xFFF) | (end - start - 64)
    elif kind == "lower_address":
        bad = completion_tlp(fields, start, end, end, PEER_ID)
        bad.dws[2] = (bad.dws[2] & ~0x7F) | ((start + 4) & 0x7F)
    elif kind == "too_many_bytes":
        bad = completion_tlp(fields, start, end + 64, end + 64, PEER_ID)
        bad.dws[1] = (bad.dws[1] & ~0xFFF) | (end - start)
    elif kind == "off_boundary":
        bad = completion_tlp(fields, start, start + 32, end, PEER_ID)
    elif kind == "duplicate":
        for cpl in proper:
            env.b.inject(cpl)
        await wait_reads(env, requester, [read], [1])
        bad = completion_tlp(fields, start, end, end, PEER_ID)
        follow = []
    else:
        raise ValueError(kind)

    # Send the wrong completion and check that nothing reaches side a
    env.log.info("%s: sending %r for %r", kind, bad, read)
    answered = len(requester.of(read))
    env.b.inject(bad)
    await env.wait_for(lambda: bad.done_cycle is not None, 400, "the wrong completion's end")
    await env.cycles(200)
    env.check(len(requester.of(read)) == answered, "%s: side a got %s after the wrong completion" % (
        kind, [describe(raw) for raw in requester.of(read)[answered:]]))

    # Check the counter and the last log of side b
    value = await counter_value(env, 1, EVT_CPL_UNEXP)
    env.check(value == before + 1, "%s: CPL_UNEXP of side b went from %d to %d" % (kind, before, value))
    log = await last_log(env, 1)
    want = [(1 << 31) | EVT_CPL_UNEXP] + bad.dws[:3] + [0]
    env.check(log == want, "%s: last log of side b %s, expected %s" % (kind, dump_dws(log), dump_dws(want)))
    env.log.info("%s: dropped, counted and logged on side b", kind)

    # Finish the read with proper completions
    for cpl in follow:
        env.b.inject(cpl)
    await wait_reads(env, requester, [read], [1])
    await env.cycles(20)
    check_read(env, requester, read, expected_pieces(env, read, 512, 512))
    await finish(env)


@cocotb.test()
async def test_unexpected_no_entry(dut):
    """Completion for a tag with no entry."""
    await unexpected_case(Env(dut, watchdog=100000), "no_entry")


@cocotb.test()
async def test_unexpected_requester_id(dut):
    """Completion with another requester ID than side b's function."""
    await unexpected_case(Env(dut, watchdog=100000), "requester_id")


@cocotb.test()
async def test_unexpected_completer_id(dut):
    """Second completion of a sub-request from another completer."""
    await unexpected_case(Env(dut, watchdog=100000), "completer_id")


@cocotb.test()
async def test_unexpected_byte_count(dut):
    """Completion whose Byte Count is not what the sub-request lacks."""
    await unexpected_case(Env(dut, watchdog=100000), "byte_count")


@cocotb.test()
async def test_unexpected_lower_address(dut):
    """Completion whose Lower Address is not the first byte the sub-request lacks."""
    await unexpected_case(Env(dut, watchdog=100000), "lower_address")


@cocotb.test()
async def test_unexpected_too_many_bytes(dut):
    """Completion that brings more bytes than remain."""
    await unexpected_case(Env(dut, watchdog=100000), "too_many_bytes")


@cocotb.test()
async def test_unexpected_off_boundary(dut):
    """Partial completion that ends off a 64-byte boundary."""
    await unexpected_case(Env(dut, watchdog=100000), "off_boundary")


@cocotb.test()
async def test_unexpected_duplicate(dut):
    """Duplicate completion after the sub-request's last byte."""
    await unexpected_case(Env(dut, watchdog=100000), "duplicate")


# Error status and poison from the peer

async def peer_status(env, mode):
    tags, peer, requester = await read_setup(env, mode=mode, auto=False)
    name = "all-ones" if mode else "completer-abort"

    async def run(read, failures, order, partial=()):
        """Answer the sub-requests of one read in the given order, failing some with a status."""
        env.a.inject(read.raw)
        subs = sub_requests(read.egress, read.length_dw, read.first_be, read.last_be, 512)
        await env.wait_for(lambda: len(peer.waiting) == len(subs), 2000, "%d sub-requests" % len(subs))
        check_subs(env, peer, read, 512)
        requests = [peer.take(sub.addr) for sub in subs]
        for number in order:
            if number in partial:
                first = completions_for(requests[number], 64, PEER_ID)[0]
                env.b.inject(first)
            if number in failures:
                fields = T.parse(requests[number].dws)
                start = subs[number].first_byte + (64 if number in partial else 0)
                env.b.inject(completion_tlp(fields, start, subs[number].first_byte + subs[number].byte_count,
                                            subs[number].first_byte + subs[number].byte_count, PEER_ID,
                                            status=failures[number]))
            else:
                peer.answer(requests[number])
            await env.cycles(30)
        passed_on = {number: status if status in (T.CPL_UR, T.CPL_CA) else T.CPL_CA
                     for number, status in failures.items()}
        expected = expected_pieces(env, read, 512, 512, failed=passed_on)
        await wait_reads(env, requester, [read], [len(expected)])
        await env.cycles(200)
        check_read(env, requester, read, expected)
        env.log.info("%s mode, %r: %s", name, read, [describe(raw) for raw in requester.of(read)])

    env.log.info("two-step read whose second sub-request gets UR")
    await run(Read(env, tags, 2, 0x5_0000, 128), {1: T.CPL_UR}, [0, 1])
    env.log.info("four-step read whose second sub-request gets CA after the later ones completed")
    await run(Read(env, tags, 2, 0x5_1000, 256), {1: T.CPL_CA}, [0, 2, 3, 1])
    env.log.info("four-step read whose third sub-request gets CA before the last one is answered")
    await run(Read(env, tags, 4, 0x5_2000, 256), {2: T.CPL_CA}, [0, 1, 2, 3])
    env.log.info("one-step read that gets CA after partial data")
    await run(Read(env, tags, 4, 0x5_3000, 64), {0: T.CPL_CA}, [0], partial=(0,))
    env.log.info("one-step read that gets a reserved status, handled as CA")
    await run(Read(env, tags, 4, 0x5_4000, 16), {0: 0x5}, [0])
    await read_counters(env)
    unexpected = await counter_value(env, 1, EVT_CPL_UNEXP)
    env.check(unexpected == 0, "completions for orphans or freed tags were counted as unexpected (%d)" % unexpected)
    await check_all_tags_free(env, tags, peer, requester)
    await finish(env)


@cocotb.test()
async def test_peer_status_abort_mode(dut):
    """UR and CA from the peer in completer-abort mode, one in the middle of a multi-step read."""
    await peer_status(Env(dut, watchdog=150000), 0)


@cocotb.test()
async def test_peer_status_all_ones(dut):
    """UR and CA from the peer in all-ones mode."""
    await peer_status(Env(dut, watchdog=150000), 1)


@cocotb.test()
async def test_poisoned_completion(dut):
    """Poisoned completions from the peer poison exactly the pieces they overlap."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env, mps=128, auto=False)

    # Answer each sub-request in 64-byte completions, one of them poisoned
    cases = [(Read(env, tags, 2, 0x7_0000, 128), 1, 1), (Read(env, tags, 2, 0x7_1000, 128), 0, 3),
             (Read(env, tags, 4, 0x7_2040, 64), 0, 0)]
    for read, step, index in cases:
        env.a.inject(read.raw)
        subs = sub_requests(read.egress, read.length_dw, read.first_be, read.last_be, 512)
        await env.wait_for(lambda: len(peer.waiting) == len(subs), 2000, "%d sub-requests" % len(subs))
        requests = [peer.take(sub.addr) for sub in subs]
        poisoned = []
        for number, request in enumerate(requests):
            sent = peer.answer(request, split=64, poison=(index,) if number == step else ())
            poisoned += [cpl.span for cpl in sent if cpl.dws[0] & EP_BIT]
        expected = expected_pieces(env, read, 512, 128, poisoned=poisoned)
        await wait_reads(env, requester, [read], [len(expected)])
        await env.cycles(20)
        check_read(env, requester, read, expected)
        env.log.info("%r: poisoned peer data %s, pieces %s", read, [(hex(low), hex(high)) for low, high in poisoned],
                     [describe(raw) for raw in requester.of(read)])

    # Check the counters and AER status of side b, where the poisoned completions entered
    await read_counters(env)
    await config_read(env, 1, CAP_AER + 0x04)
    await finish(env)


# Credits

@cocotb.test()
async def test_read_nph_starved(dut):
    """Posted writes toward b pass a read whose NPH credits are starved on side b."""
    env = Env(dut, watchdog=100000)
    tags, peer, requester = await read_setup(env)
    side = env.b
    side.tx.mode[2] = "starve"
    side.tx.release(2)
    side.tx.limit[2] = side.tx.consumed[2]

    # Queue a read, then writes behind it
    read = Read(env, tags, 2, 0x8_0000, 64)
    env.a.inject(read.raw)
    await env.cycles(20)
    writes = [env.a.inject(T.mem_write(BAR2_BASE[0] + 0x8_1000 + 0x100 * number, bytes([number]) * 128,
                                       rid=ALLOWED_RIDS[0])) for number in range(20)]
    await env.wait_for(lambda: not any(piece.source in writes for piece in env.scoreboard.posted[1]), 3000,
                       "the writes on side b")
    env.check(not peer.requests, "the read left side b without NPH credit")
    env.log.info("20 writes passed the read waiting for NPH credit")

    # Release NPH credits
    side.tx.limit[2] = (side.tx.consumed[2] + side.tx_fc_init[2]) % 256
    side.tx.mode[2] = "free"
    await wait_reads(env, requester, [read], [1])
    await env.cycles(20)
    check_read(env, requester, read, expected_pieces(env, read, 512, 512))
    await finish(env)


@cocotb.test()
async def test_read_cplh_starved(dut):
    """Completions toward a wait for CPLH credit while posted writes toward a pass them."""
    env = Env(dut, watchdog=100000)
    env.a.tx_fc_init = [64, 1024, 32, 256, 8, 0]
    env.a.tx_fc_inf = (False, False, False, False, False, True)
    tags, peer, requester = await read_setup(env)
    side = env.a
    side.tx.mode[4] = "starve"
    side.tx.release(4)
    side.tx.limit[4] = side.tx.consumed[4]

    # Queue answered reads, then writes from b toward a
    reads = [Read(env, tags, 4, 0x9_0000 + 0x100 * number, 32) for number in range(8)]
    for read in reads:
        env.a.inject(read.raw)
    await env.wait_for(lambda: len(peer.requests) == len(reads), 2000, "the sub-requests on side b")
    await env.cycles(100)
    writes = [env.b.inject(T.mem_write(BAR2_BASE[1] + 0x9_1000 + 0x100 * number, bytes([number]) * 64,
                                       rid=ALLOWED_RIDS[0])) for number in range(30)]
    await env.wait_for(lambda: not any(piece.source in writes for piece in env.scoreboard.posted[0]), 3000,
                       "the writes on side a")
    env.check(not any(requester.of(read) for read in reads), "a completion left side a without CPLH credit")
    env.log.info("30 writes passed 8 completions waiting for CPLH credit")

    # Release CPLH credits
    side.tx.mode[4] = "free"
    side.tx.limit[4] = (side.tx.consumed[4] + side.tx_fc_init[4]) % 256
    await wait_reads(env, requester, reads, [1] * len(reads))
    await env.cycles(20)
    for read in reads:
        check_read(env, requester, read, expected_pieces(env, read, 512, 512))
    await finish(env)


# Root complex models at both ends

@cocotb.test()
async def test_read_via_root_complex(dut):
    """Side a's root complex reads through BAR2 from side b's host memory, completions cut and reordered."""
    env = Env(dut, watchdog=150000)
    attach_memory(env)
    await bring_up(env, mps=(2, 2))
    await set_device_control(env, 0, mps=256)
    await set_device_control(env, 1, mps=512, mrrs=512)
    await env.a.apb.write(APB_CPL_TIMEOUT, CPL_TIMEOUT_US)
    env.b.cpl_delay = (0, 60)
    env.b.cpl_split_rcb = 64

    # Read at several sizes and alignments, all outstanding at once
    cases = [(0x0, 4), (0x1003, 5), (0x2040, 512), (0x3000, 4096), (0x40F0, 300), (0x5004, 0), (0x6001, 2)]
    tasks = [cocotb.start_soon(env.a.rc_read(BAR2_BASE[0] + offset, size, timeout_us=40)) for offset, size in cases]
    for (offset, size), task in zip(cases, tasks):
        completions = await task
        env.check(completions and all(cpl.status == 0 for cpl in completions),
                  "root complex read of %d bytes at %#x got %s" % (size, offset, completions))
        data = b"".join(bytes(cpl.get_data())[cpl.lower_address & 3 if number == 0 else 0:]
                        for number, cpl in enumerate(completions))
        counts = [cpl.byte_count for cpl in completions]
        env.log.info("root complex read of %d bytes at %#x: %d completions, byte counts %s", size, offset,
                     len(completions), counts)
        env.check(counts[0] == max(size, 1), "read of %d bytes at %#x: first Byte Count %d" % (size, offset,
                                                                                              counts[0]))
        if size:
            want = host_bytes(env, 1, XLAT2[0] + offset, size)
            env.check(data[:size] == want, "read of %d bytes at %#x returned other data than b's memory" % (
                size, offset))
    await finish(env)
