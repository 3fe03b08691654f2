# Peer completer for directed read tests

import random

import cocotb

from . import tlp as T
from .readmodel import byte_range

PEER_ID = 0x0008
CPL_CRS = 2


class Responder:
    """Takes the reads that leave on one side and answers them from that host's memory after a delay.

    fault(raw) may return None, "ur", "ca", "crs", "poison", "drop" or "unexpected" for each read.
    """

    def __init__(self, env, side, delay=(0, 0), rcb=64, mps=128, fault=None, completer=PEER_ID):
        self.env = env
        self.side = side
        self.index = "ab".index(side.name)
        self.delay = delay
        self.rcb = rcb
        self.mps = mps
        self.fault = fault
        self.completer = completer
        self.due = []
        self.sequence = 0
        self.answered = 0
        self.faults = []
        self.rcb_cut = 0.5
        side.egress_filter = lambda raw: raw.type == T.TYPE_MEM and not raw.has_data
        env.hooks.append(self.tick)
        self.task = cocotb.start_soon(self.collect())

    def stop(self):
        self.side.egress_filter = None
        self.env.hooks.remove(self.tick)
        self.task.cancel()

    async def collect(self):
        while True:
            raw = await self.side.egress_taken.get()
            if raw.nullify:
                continue
            self.schedule(raw)

    def schedule(self, raw):
        fault = self.fault(raw) if self.fault else None
        if fault:
            self.faults.append((fault, raw))
            self.env.cover["peer fault %s" % fault] += 1
        if fault == "drop":
            return
        release = (raw.done_cycle or self.env.cycle) + random.randint(*self.delay)
        for cpl in self.completions(raw, fault):
            self.sequence += 1
            self.due.append((release, self.sequence, cpl))
        self.due.sort(key=lambda item: item[:2])

    def tick(self, cycle):
        while self.due and self.due[0][0] <= cycle:
            self.side.inject(self.due.pop(0)[2])
            self.answered += 1

    def completions(self, raw, fault):
        """Completions for one read, cut at the RCB and the MPS as a completer may."""
        fields = T.parse(raw.dws)
        rid, tag = fields["rid"], fields["tag"]
        first_byte, byte_count = byte_range(fields["address"], fields["length"], fields["first_be"],
                                            fields["last_be"])
        if fault == "unexpected":
            # A stray completion with a wrong requester ID or Byte Count goes ahead of the real answer.
            if random.random() < 0.5:
                stray = T.completion(self.completer, T.CPL_SC, rid ^ 0x0100, tag, byte_count & 0xFFF,
                                     first_byte & 0x7F, data=[0])
            else:
                stray = T.completion(self.completer, T.CPL_SC, rid, tag, (byte_count + 4) & 0xFFF,
                                     first_byte & 0x7F, data=[0])
            return [stray] + self.completions(raw, None)
        if fault in ("ur", "ca", "crs"):
            status = {"ur": T.CPL_UR, "ca": T.CPL_CA, "crs": CPL_CRS}[fault]
            return [T.completion(self.completer, status, rid, tag, byte_count & 0xFFF, first_byte & 0x7F)]
        host = self.memory(fields["address"], 4 * fields["length"])
        dws = T.bytes_to_dws(host)
        result = []
        address = first_byte
        end = first_byte + byte_count
        position = 0
        while address < end:
            limit = min(end, (address // self.mps + 1) * self.mps)
            if random.random() < self.rcb_cut:
                limit = min(limit, (address // self.rcb + 1) * self.rcb)
            count = ((limit + 3) // 4) - (address // 4)
            cpl = T.completion(self.completer, T.CPL_SC, rid, tag, (end - address) & 0xFFF, address & 0x7F,
                               data=dws[position:position + count])
            if fault == "poison":
                cpl.dws[0] |= 1 << 14
            result.append(cpl)
            position += count
            address = limit
        return result

    def memory(self, address, length):
        for base, region in self.side.host_memory:
            if base <= address and address + length <= base + region.size:
                return bytes(region.mem[address - base:address - base + length])
        return bytes(length)


class HeldPeer(Responder):
    """Completer that holds the reads it takes until the test answers them.

    hold(raw) decides per read; a read it declines is answered after delay as by a Responder.
    """

    def __init__(self, env, side, hold=None, delay=(0, 0), mps=256, completer=PEER_ID):
        super().__init__(env, side, delay=delay, mps=mps, completer=completer)
        self.rcb_cut = 0.0
        self.hold = hold or (lambda raw: True)
        self.held = []
        self.seen = []

    def schedule(self, raw):
        raw.seen_cycle = self.env.cycle
        self.seen.append(raw)
        if self.hold(raw):
            self.held.append(raw)
            return
        super().schedule(raw)

    def answer(self, raw, at=None, status=None):
        """Queue the completions of one held read for cycle at (default now)."""
        if raw in self.held:
            self.held.remove(raw)
        release = self.env.cycle if at is None else at
        for cpl in self.completions(raw, status):
            self.sequence += 1
            self.due.append((release, self.sequence, cpl))
        self.due.sort(key=lambda item: item[:2])

    def answer_all(self):
        for raw in list(self.held):
            self.answer(raw)

    def addresses(self):
        return [T.parse(raw.dws)["address"] for raw in self.seen]
