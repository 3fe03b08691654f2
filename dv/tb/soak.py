# Soak test steps

import random

import cocotb

from . import tlp as T
from .bringup import (bar0_write, config_write, lut_write, random_read, random_write, window_span, ALLOWED_RIDS,
                      XLAT2, XLAT4)
from .ecc import _walk, request, WriteCorrupter
from .model import CAP_EXP, EVT_ECC_COR, EVT_ECC_UNCOR
from .peer import Responder
from .records import COPY_BITS, SECOND_WORD_LSB, record_fields

REQUESTERS = ALLOWED_RIDS[:3]
# A requester on no allow list, so its requests end as completer aborts
STRANGER = 0x0300
DEVCTL2_IDO = (1 << 8) | (1 << 9)
APB_BAR0 = (0x4000, 0x8000)
# SECDED (72,64) code word
SECDED_WORD = 72
# Cycles after an injection in which new predictions may still take the error
MARK_CYCLES = 16
LUT_OFFSET = 0x800
WIN_ALL = 0x7

# Peer faults and how often the fault peer takes a read
FAULTS = ("ur", "ca", "crs", "poison", "drop", "late", "unexpected")
FAULT_SHARE = 0.08


class FaultPeer(Responder):
    """Takes a share of the reads that leave on one side and answers them with a fault.

    The root complex answers the rest. "late" aims the answer at the read's timeout, so that the completion
    and the timeout sweep can meet on one tag.
    """

    def __init__(self, env, side, share=FAULT_SHARE):
        super().__init__(env, side, delay=(0, 300), mps=128, rcb=64)
        self.share = share
        self.fault = self.pick
        self.index = "ab".index(side.name)
        side.egress_filter = self.take

    def take(self, raw):
        return raw.type == T.TYPE_MEM and not raw.has_data and random.random() < self.share

    def pick(self, raw):
        return random.choice(FAULTS)

    def schedule(self, raw):
        self.mps = self.env.model.function[self.index].host_mps_bytes()
        fault = self.pick(raw)
        self.faults.append((fault, raw))
        self.env.cover["peer fault %s" % fault] += 1
        if fault == "drop":
            return
        release = self.env.cycle + random.randint(*self.delay)
        if fault == "late":
            sub = self.env.model.reads.by_tag[self.index].get(T.parse(raw.dws)["tag"])
            if sub is not None:
                release = max(release, sub.read.cycle + self.env.model.reads.timeout_cycles() +
                              random.randint(-80, 120))
            fault = None
        for cpl in self.completions(raw, fault):
            self.sequence += 1
            self.due.append((release, self.sequence, cpl))
        self.due.sort(key=lambda item: item[:2])

    def tick(self, cycle):
        # Answers for a link that went down are lost with it
        if self.side.down_noted or not self.side.link:
            self.due.clear()
            return
        super().tick(cycle)


def zero_length_write(index, window=2):
    """A posted write of Length 1 with both byte enables 0000."""
    write = random_write(index, window=window, size=4, max_bytes=4)
    write.dws[1] &= ~0xFF
    return write


def soak_read(env, index, rid, tag, segments):
    """A random read through any window, in the lookup-table window only through the segments given."""
    while True:
        raw = random_read(env, index, rid, tag, max_bytes=4096)
        base, span = window_span(env, index, 1)
        address = T.parse(raw.dws)["address"]
        if not base <= address < base + span or (address - base) // (span >> 8) in segments:
            return raw


async def map_segments(env, index, count):
    """Map count random lookup-table segments of function index over APB; the rest stay invalid."""
    generator = random.Random(23 + index)
    segments = sorted(generator.sample(range(256), count))
    targets = {}
    base = APB_BAR0[index] + LUT_OFFSET
    for segment in segments:
        target = generator.choice((XLAT2, XLAT4))[index] + 0x1000 * generator.randrange(256)
        targets[segment] = target
        await env.a.apb.write(base + 8 * segment, (target & 0xFFFFF000) | 1)
        await env.a.apb.write(base + 8 * segment + 4, target >> 32)
    for slot, rid in enumerate(REQUESTERS):
        await env.a.apb.write(APB_BAR0[index] + 0x100 + 4 * slot, (1 << 31) | rid)
    await env.a.apb.write(APB_BAR0[index] + 0x004, WIN_ALL)
    return targets


class Stimulus:
    """Random reads, writes and doorbells from several requester IDs, with the reads kept for the final checks.

    Reads and most writes use the mapped lookup-table segments except those rewritten under traffic. A few
    writes go to unmapped segments and end as unsupported requests.
    """

    def __init__(self, env, mapped, rewritten):
        self.env = env
        self.reads = []
        self.next_tag = {}
        self.segments = [sorted(set(mapped[index]) - set(rewritten[index])) for index in range(2)]
        self.unmapped = [sorted(set(range(256)) - set(mapped[index])) for index in range(2)]

    def take_tag(self, index, rid):
        tag = self.next_tag.get((index, rid), 0x40)
        if tag > 0x3FF:
            raise AssertionError("requester %04x of side %d ran out of tags" % (rid, index))
        self.next_tag[(index, rid)] = tag + 1
        return tag

    def burst(self, count, doorbells=True):
        env = self.env
        for number in range(count):
            for index in range(2):
                side = (env.a, env.b)[index]
                if not side.link or side.down_noted:
                    continue
                rid = random.choice(REQUESTERS)
                raw = soak_read(env, index, rid, self.take_tag(index, rid), self.segments[index])
                raw.side = index
                self.reads.append(side.inject(raw))
                side.inject(self.write(index))
                if random.random() < 0.04:
                    # A short good write and an unsupported request that can share one beat
                    side.inject(random_write(index, size=random.randint(1, 32), max_bytes=32, rids=REQUESTERS))
                    side.inject(lut_write(env, index, segment=random.choice(self.unmapped[index]), size=16,
                                          rids=REQUESTERS))
                if random.random() < 0.03:
                    stranger = random_read(env, index, STRANGER, self.take_tag(index, STRANGER), max_bytes=256)
                    stranger.side = index
                    self.reads.append(side.inject(stranger))
                if doorbells and random.random() < 0.05:
                    side.inject(doorbell(env, index, 1 << random.randrange(4)))

    def write(self, index):
        kind = random.random()
        mps = self.env.model.function[index].host_mps_bytes()
        if kind < 0.03:
            return zero_length_write(index)
        if kind < 0.05:
            return lut_write(self.env, index, segment=random.choice(self.unmapped[index]), max_bytes=mps,
                             rids=REQUESTERS)
        if kind < 0.35:
            segment = random.choice(self.segments[index])
            return lut_write(self.env, index, segment=segment, max_bytes=mps, rids=REQUESTERS)
        return random_write(index, max_bytes=mps, rids=REQUESTERS)


def doorbell(env, index, bits):
    function = env.model.function[index]
    return T.mem_write(function.bar_base(0) + 0x408, bits.to_bytes(4, "little"), rid=0x0000)


async def enable_ido(env, index):
    await config_write(env, index, CAP_EXP + 0x28, DEVCTL2_IDO)


async def open_lookup_again(env, index):
    """Window control resets with the function, the lookup table and allow lists do not."""
    await bar0_write(env, index, 0x004, WIN_ALL)


async def rewrite_lut(env, index, segment, target):
    """Rewrite one lookup-table entry over APB, LO then HI, as the management core would."""
    apb = random.choice((env.a.apb, env.b.apb))
    offset = APB_BAR0[index] + LUT_OFFSET + 8 * segment
    await apb.write(offset, (target & 0xFFFFF000) | 1)
    await apb.write(offset + 4, target >> 32)


class RamSet:
    """The RAM models with an error injection port, grouped by the unit that holds them."""

    def __init__(self, env):
        self.env = env
        found = []
        _walk(env.dut, 8, found)
        self.groups = {}
        for ram in found:
            path = ram._path.lower()
            direction = "a2b" if "a2b" in path else "b2a" if "b2a" in path else None
            unit = "pbuf" if "pbuf" in path else "cplbuf" if "cplbuf" in path else "tag" if "tag" in path else None
            if unit == "cplbuf" and "u_rec_" in path:
                unit = "record"
            if direction is None or unit is None:
                env.log.info("RAM model %s belongs to no known unit, no errors injected", ram._path)
                continue
            if unit == "record" and len(ram.inj_mask) != 2 * COPY_BITS:
                env.fail("piece record RAM %s is %d bits wide, the specification gives two copies of %d" % (
                    ram._path, len(ram.inj_mask), COPY_BITS))
            if unit != "record" and len(ram.inj_mask) % SECDED_WORD:
                env.log.info("RAM model %s (%d bits) holds no SECDED words, no errors injected", ram._path,
                             len(ram.inj_mask))
                continue
            self.groups.setdefault((unit, direction), []).append(ram)
        for key, rams in sorted(self.groups.items()):
            env.log.info("%s %s: %s", key[0], key[1], ", ".join("%s (%d x %d)" % (ram._path, 1 << len(ram.inj_addr),
                                                                                len(ram.inj_mask)) for ram in rams))


def write_port(ram):
    """Write enable, chip enable (or None) and write address of a RAM model."""
    names = {name for name, _ in ram._items()}
    if "waddr" in names:
        return ram.we, None, ram.waddr
    return ram.we, ram.ce, ram.addr


def error_mask(width, bits):
    """Flip bits among the first 64, so that a double error lands in one code word."""
    return sum(1 << position for position in random.sample(range(min(width, 64)), bits))


def record_mask(generator, bits):
    """Bits to flip in a piece record word: one or two in one code word, sometimes one more in the other copy."""
    copy = generator.randrange(2)
    low, high = generator.choice(((0, SECOND_WORD_LSB), (SECOND_WORD_LSB, COPY_BITS)))
    flips = [COPY_BITS * copy + bit for bit in generator.sample(range(low, high), bits)]
    if generator.random() < 0.5:
        flips.append(COPY_BITS * (1 - copy) + generator.randrange(COPY_BITS))
    return sum(1 << bit for bit in flips), flips


class Injector:
    """Single- and double-bit errors in live words of the posted buffer, completion buffer, piece record and
    tracker RAMs."""

    def __init__(self, env):
        self.env = env
        self.rams = RamSet(env)
        self.count = {}
        self.marked = {"a2b": [], "b2a": []}
        self.partial = {"a2b": [], "b2a": []}
        self.tracked = {"a2b": [], "b2a": []}
        self.record_random = random.Random(env.seed * 7919 + 17)

    def kinds(self):
        """Buffer error kinds to draw from; piece records take their errors through inject_record."""
        kinds = []
        for unit, direction in self.rams.groups:
            if unit == "record":
                continue
            kinds.append((unit, direction, 1))
            # The specification gives no outcome for an uncorrectable tracker error
            if unit != "tag":
                kinds.append((unit, direction, 2))
        return sorted(kinds)

    async def inject(self, unit, direction, bits, max_cycles=400):
        """Flip bits of the next word written in one of the unit's RAMs, once it is stored."""
        env = self.env
        ports = [(ram, write_port(ram)) for ram in self.rams.groups[(unit, direction)]]
        for _ in range(max_cycles):
            await env.next_cycle()
            written = [(ram, address.value.to_unsigned()) for ram, (we, ce, address) in ports
                       if int(we.value) and (ce is None or int(ce.value))]
            if written:
                break
        else:
            env.log.info("no %s %s RAM written in %d cycles, no error injected", unit, direction, max_cycles)
            return
        ram, address = random.choice(written)
        await env.next_cycle()
        request(ram, address, error_mask(len(ram.inj_mask), bits))
        env.log.info("%d-bit error in %s word %d in cycle %d", bits, ram._path, address, env.cycle)
        env.cover["%d-bit error injected in %s" % (bits, unit)] += 1
        self.count[(unit, direction, bits)] = self.count.get((unit, direction, bits), 0) + 1
        if bits == 2:
            await self.mark(unit, direction)
        else:
            await env.next_cycle()

    async def inject_record(self, stop):
        """Flip bits of the next piece record written in either direction, at the edge that writes it.

        The record names its piece, so the scoreboard expects that piece exactly: corrected, or poisoned when
        a code word of one copy is uncorrectable and the piece has data. The draws come from a generator of
        their own, so that the rest of the stimulus of a seed stays as it was without record errors.
        """
        env = self.env
        bits = self.record_random.choice((1, 2))
        rams = [(direction, ram) for direction in ("a2b", "b2a") for ram in self.rams.groups[("record", direction)]]
        while not stop():
            await env.next_cycle()
            written = [(direction, ram) for direction, ram in rams if int(ram.ce.value) and int(ram.we.value)]
            if written:
                break
        else:
            env.log.info("no piece record written before the traffic ended, no error injected")
            return

        # Request the flip for the write due at the next edge
        direction, ram = self.record_random.choice(written)
        address = ram.addr.value.to_unsigned()
        fields = record_fields(ram.wdata.value.to_unsigned() & ((1 << COPY_BITS) - 1))
        mask, flips = record_mask(self.record_random, bits)
        request(ram, address, mask)
        requester = 0 if direction == "a2b" else 1
        action = "poison" if bits == 2 else "correct"
        env.scoreboard.expect_record_error(requester, fields, action)
        env.log.info("%d-bit error (bits %s) in piece record %s written to %s row %d in cycle %d", bits, flips,
                     fields, ram._path, address, env.cycle)
        env.cover["%d-bit error injected in record" % bits] += 1
        self.count[("record", direction, bits)] = self.count.get(("record", direction, bits), 0) + 1

    async def mark(self, unit, direction, until=None):
        """Let what the error can reach arrive poisoned or nullified, never as wrong good data.

        Marks for 16 cycles, or until until() holds.
        """
        env = self.env
        requester = 0 if direction == "a2b" else 1
        board = env.scoreboard
        side = (env.a, env.b)[requester]
        count = 0
        while (until is None and count < MARK_CYCLES) or (until is not None and not until()):
            count += 1
            if unit == "pbuf":
                # The write in mid-reception is predicted only at its end
                partial = side.partial()
                if partial is not None and not getattr(partial, "may_fail", False):
                    partial.may_fail = True
                    partial.ecc_error = True
                    self.partial[direction].append(partial)
                for piece in board.posted[1 - requester]:
                    if not getattr(piece, "may_fail", False) and not getattr(piece, "optional", False):
                        piece.may_fail = True
                        piece.source.ecc_error = True
                        self.marked[direction].append(piece)
            else:
                # Reads still open, and pieces already predicted of reads that have finished
                reads = [read for read in env.model.reads.open_reads if read.index == requester]
                reads += [read for read in env.model.reads.recent if read.index == requester and any(
                    cpl in board.local[requester] for sub in read.subs for cpl in sub.emitted)]
                for read in reads:
                    if not read.may_fail:
                        read.may_fail = True
                        self.tracked[direction].append(read)
                    for sub in read.subs:
                        for cpl in sub.emitted:
                            cpl.may_fail = True
            await env.next_cycle()

    async def corrupt_write(self, index, write):
        """Send a write and flip two bits of its second ring line every time that line is written."""
        env = self.env
        direction = ("a2b", "b2a")[index]
        corrupter = WriteCorrupter(env, self.rams.groups[("pbuf", direction)][0], bits=2)
        write.may_fail = True
        write.ecc_error = True
        self.partial[direction].append(write)
        (env.a, env.b)[index].inject(write)

        # Other writes toward the peer may own the corrupted line, so mark them all while it is armed
        done = []
        marker = cocotb.start_soon(self.mark("pbuf", direction, until=lambda: bool(done)))
        line = await corrupter.run(lambda: write.done_cycle is not None and env.cycle > write.done_cycle + 8, skip=1)
        corrupter.close()
        await env.cycles(MARK_CYCLES)
        done.append(True)
        await marker
        env.log.info("slow write %r: ring line %s corrupted %d times", write, line, len(corrupter.writes))
        if corrupter.writes:
            self.count[("pbuf", direction, 2)] = self.count.get(("pbuf", direction, 2), 0) + 1
            env.cover["2-bit error injected in pbuf"] += 1

    def failed(self, direction):
        """Marked writes and pieces of one direction that arrived poisoned or nullified."""
        sources = {id(piece.source): piece.source for piece in self.marked[direction]}
        sources.update((id(raw), raw) for raw in self.partial[direction])
        writes = sum(1 for source in sources.values() if getattr(source, "failed_seen", False))
        pieces = sum(1 for read in self.tracked[direction] for sub in read.subs for cpl in sub.emitted
                     if getattr(cpl, "seen_poisoned", False))
        pieces += self.env.scoreboard.record_poisoned[0 if direction == "a2b" else 1]
        return writes, pieces


async def sync_ecc_counters(env, injector, read_counter):
    """Take the ECC counts of both sides from the bridge, after checking them against what was injected.

    Errors are counted once per line read, so the exact count is open. A side may count uncorrectable errors
    only if a double-bit error went into a buffer whose errors it counts, and corrected ones only after
    single-bit errors.
    """
    counted_on = {"pbuf": {"a2b": 0, "b2a": 1}, "cplbuf": {"a2b": 1, "b2a": 0}, "record": {"a2b": 1, "b2a": 0},
                  "tag": {"a2b": None, "b2a": None}}
    for index in range(2):
        for event, bits in ((EVT_ECC_UNCOR, 2), (EVT_ECC_COR, 1)):
            seen = await read_counter(env, index, event)
            predicted = env.model.counters[index][event]
            injected = sum(count for (unit, direction, size), count in injector.count.items()
                           if size == bits and counted_on[unit][direction] in (index, None))
            env.log.info("side %s: %s %d, model %d, %d-bit errors injected into buffers counted here %d",
                         "ab"[index], "ECC_UNCOR" if bits == 2 else "ECC_COR", seen, predicted, bits, injected)
            env.check(seen >= predicted, "side %s: %s fell to %d below the %d already counted" % (
                "ab"[index], "ECC_UNCOR" if bits == 2 else "ECC_COR", seen, predicted))
            env.check(seen == predicted or injected, "side %s: %s counted %d errors with none injected" % (
                "ab"[index], "ECC_UNCOR" if bits == 2 else "ECC_COR", seen - predicted))
            for _ in range(seen - predicted):
                env.model.event(index, event)
