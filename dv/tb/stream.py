# Stream beat packing and credit metering

import collections
import random

from .tlp import RawTlp, NP

HALF_DW = 16
HDR_MOD = 1 << 8
DATA_MOD = 1 << 12

# s_fc and m_rxfc type order
FC_TYPES = ("ph", "pd", "nph", "npd", "cplh", "cpld")


def need(raw):
    """Credits a TLP takes: (header type index, data type index, data units)."""
    cls = raw.fc_class()
    return 2 * cls, 2 * cls + 1, raw.data_credits()


def fits(limit, consumed, amount, modulus):
    return (limit - (consumed + amount)) % modulus <= modulus // 2


class ProtocolError(AssertionError):
    pass


class RxDriver:
    """Packs queued TLPs into receive beats, gated by the DUT's advertised credits."""

    def __init__(self, name):
        self.name = name
        self.queue = []
        self.current = None
        self.offset = 0
        self.beat = None
        self.idle_prob = 0.0
        self.pack_two = True
        self.hold_cycles = 0
        self.beat_gap = 0
        self.limit = [0] * 6
        self.consumed = [0] * 6
        self.infinite = [False] * 6
        self.credit_gate = True
        self.on_accept = None
        self.cover = None
        self.beats_sent = 0
        self.end_cycle = None

    def reset_credits(self, init):
        self.limit = list(init)
        self.consumed = [0] * 6
        self.infinite = [v == 0 for v in init]

    def add_return(self, index, amount):
        modulus = HDR_MOD if index % 2 == 0 else DATA_MOD
        self.limit[index] = (self.limit[index] + amount) % modulus

    def credits_ok(self, raw):
        hidx, didx, units = need(raw)
        ok = self.infinite[hidx] or fits(self.limit[hidx], self.consumed[hidx], 1, HDR_MOD)
        if units and not self.infinite[didx]:
            ok = ok and fits(self.limit[didx], self.consumed[didx], units, DATA_MOD)
        return ok

    def next_sendable(self):
        """Position of the next TLP to send: the head, or a later posted TLP or completion that passes blocked reads.

        Posted requests and completions must be able to pass non-posted requests that wait for credits, as on a
        real link. Otherwise completions queued behind reads that wait for tags would never arrive.
        """
        for position, raw in enumerate(self.queue):
            if not self.credit_gate or self.credits_ok(raw):
                if position and raw.fc_class() == NP:
                    return None
                return position
            if raw.fc_class() != NP:
                return None
        return None

    def charge(self, raw, sign):
        hidx, didx, units = need(raw)
        if not self.infinite[hidx]:
            self.consumed[hidx] = (self.consumed[hidx] + sign) % HDR_MOD
        if units and not self.infinite[didx]:
            self.consumed[didx] = (self.consumed[didx] + sign * units) % DATA_MOD

    def idle(self):
        return not self.queue and self.current is None and self.beat is None

    def mid_tlp(self):
        return self.current is not None or self.beat is not None

    def abandon(self):
        """Forget everything in flight; return the TLP whose header went in but whose end did not."""
        partial = None
        candidates = [self.current] + (list(self.beat[5]) + [self.beat[6]] if self.beat else [])
        for raw in candidates:
            if raw is not None and getattr(raw, "header_accepted", False) and raw.done_cycle is None:
                partial = raw
        self.queue.clear()
        self.current = None
        self.beat = None
        self.hold_cycles = 0
        return partial

    def build(self, cycle):
        """Return the beat to present this cycle, or None."""
        if self.beat is not None:
            return self.beat
        if self.hold_cycles:
            self.hold_cycles -= 1
            return None
        if self.idle_prob and random.random() < self.idle_prob:
            return None
        data = 0
        sop = eop = nullify = last = 0
        placed = []
        used = False
        for half in range(2):
            if self.current is None:
                if not self.queue or (half == 1 and not self.pack_two):
                    break
                position = self.next_sendable()
                if position is None:
                    break
                raw = self.queue.pop(position)
                self.charge(raw, 1)
                self.current = raw
                self.offset = 0
                sop |= 1 << half
                raw.first_beat_cycle = cycle
            raw = self.current
            remaining = len(raw.dws) - self.offset
            count = min(HALF_DW, remaining)
            for k in range(count):
                data |= raw.dws[self.offset + k] << (32 * (HALF_DW * half + k))
            self.offset += count
            used = True
            if self.offset == len(raw.dws):
                eop |= 1 << half
                last |= (count - 1) << (4 * half)
                if raw.nullify:
                    nullify |= 1 << half
                placed.append(raw)
                self.current = None
        if not used:
            return None
        if self.cover is not None:
            if sop == 3:
                self.cover["rx two starts in a beat"] += 1
            if eop & 1 and sop & 2:
                self.cover["rx end in half 0, start in half 1"] += 1
        self.beat = (data, sop, eop, last, nullify, placed, self.current)
        return self.beat

    def accepted_beat(self, cycle):
        data, sop, eop, last, nullify, placed, current = self.beat
        self.beat = None
        self.beats_sent += 1
        if current is not None:
            current.header_accepted = True
            if self.beat_gap:
                self.hold_cycles = self.beat_gap
        if placed:
            self.end_cycle = cycle
        for raw in placed:
            raw.header_accepted = True
            raw.done_cycle = cycle
            if raw.nullify:
                self.charge(raw, -1)
            if self.on_accept:
                self.on_accept(raw)
        if current is not None and current.tail_delay and len(current.dws) - self.offset <= 2 * HALF_DW:
            self.hold_cycles = current.tail_delay
            current.tail_delay = 0


class TxCollector:
    """Rebuilds TLPs from transmit beats and meters the s_fc credit limits."""

    def __init__(self, name):
        self.name = name
        self.current = None
        self.nullify_seen = 0
        self.ready_prob = 1.0
        self.stall_cycles = 0
        self.limit = [0] * 6
        self.consumed = [0] * 6
        self.infinite = [False] * 6
        self.mode = ["free"] * 6
        self.held = [0] * 6
        self.on_tlp = None
        self.cover = None
        self.tlps = 0
        self.pattern = None

    def link_up(self, init, infinite=(False,) * 6):
        self.limit = list(init)
        self.consumed = [0] * 6
        self.held = [0] * 6
        self.infinite = list(infinite)

    def fc_values(self):
        return list(self.limit)

    def inf_bits(self):
        return sum(1 << i for i in range(6) if self.infinite[i])

    def ready(self):
        if self.stall_cycles:
            self.stall_cycles -= 1
            return 0
        if self.pattern is not None:
            return self.pattern()
        return 1 if self.ready_prob >= 1.0 or random.random() < self.ready_prob else 0

    def release(self, index=None):
        for i in range(6):
            if index is None or i == index:
                modulus = HDR_MOD if i % 2 == 0 else DATA_MOD
                self.limit[i] = (self.limit[i] + self.held[i]) % modulus
                self.held[i] = 0

    def hold(self, index, count=0):
        """Offer count more credits of one type, and return none of those consumed from now on."""
        self.mode[index] = "starve"
        self.release(index)
        self.limit[index] = (self.consumed[index] + count) % (HDR_MOD if index % 2 == 0 else DATA_MOD)

    def unhold(self, index):
        """Return the held credits of one type, and each later one as soon as it is consumed."""
        self.release(index)
        self.mode[index] = "free"

    def beat(self, data, sop, eop, last, nullify, cycle):
        for half in range(2):
            half_data = (data >> (512 * half)) & ((1 << 512) - 1)
            starts = (sop >> half) & 1
            ends = (eop >> half) & 1
            if starts:
                if self.current is not None:
                    raise ProtocolError("%s: sop in half %d inside a TLP" % (self.name, half))
                self.current = RawTlp([])
                self.current.first_beat_cycle = cycle
            elif self.current is None:
                if ends:
                    raise ProtocolError("%s: eop in half %d without a TLP" % (self.name, half))
                continue
            count = ((last >> (4 * half)) & 0xF) + 1 if ends else HALF_DW
            dws = [(half_data >> (32 * k)) & 0xFFFFFFFF for k in range(count)]
            self.current.dws.extend(dws)
            if ends:
                raw = self.current
                self.current = None
                raw.nullify = bool((nullify >> half) & 1)
                raw.done_cycle = cycle
                self.finish(raw)

    def finish(self, raw):
        self.tlps += 1
        if raw.nullify:
            self.nullify_seen += 1
        else:
            expect = raw.hdr_dw + (raw.length if raw.has_data else 0) + ((raw.dws[0] >> 15) & 1)
            if len(raw.dws) != expect:
                raise ProtocolError("%s: TLP %r has %d DWs, header says %d" % (self.name, raw, len(raw.dws), expect))
            self.meter(raw)
        if self.on_tlp:
            self.on_tlp(raw)

    def meter(self, raw):
        hidx, didx, units = need(raw)
        for index, amount, modulus in ((hidx, 1, HDR_MOD), (didx, units, DATA_MOD)):
            if amount == 0 or self.infinite[index]:
                continue
            if not fits(self.limit[index], self.consumed[index], amount, modulus):
                raise ProtocolError("%s: %s sent beyond credit limit %s (consumed %d, need %d)" % (
                    self.name, raw, FC_TYPES[index], self.consumed[index], amount))
            self.consumed[index] = (self.consumed[index] + amount) % modulus
            if self.mode[index] == "free":
                self.limit[index] = (self.limit[index] + amount) % modulus
            else:
                self.held[index] += amount
                if self.cover is not None:
                    self.cover["tx %s starved" % FC_TYPES[index]] += 1


class TxFraming:
    """Start and end framing of one transmit stream, per link as the driven link_up and hot_reset values define it.

    A cycle with link_up low, or the cycle after a hot_reset pulse, is down, and its beats are not judged. Each down
    starts a new link, on which the TLP left open on the old one must never be continued or ended. Every offered beat
    is judged, and the state moves on only with ready.
    """

    def __init__(self, name, on_error):
        self.name = name
        self.on_error = on_error
        self.reset()

    def reset(self):
        self.link = 0
        self.down = True
        self.pulse = False
        self.fresh = False
        self.open = None
        self.cut = []
        self.beats = 0

    def sample(self, cycle, link_up, hot_reset, valid, ready, sop, eop, nullify, data):
        """Judge one cycle; return False for a beat that breaks the framing."""
        down = not link_up or self.pulse
        self.pulse = bool(hot_reset)

        # Open a new link at the first down cycle
        if down:
            if not self.down:
                self.link += 1
                if self.open is not None:
                    self.cut.append(dict(self.open, down=cycle))
            self.down = True
            return True
        if self.down:
            self.down = False
            self.fresh = True
        if not valid:
            return True

        # Judge the offered beat half by half
        current = self.open if self.open is not None and self.open["link"] == self.link else None
        old = self.open if current is None else None
        for half in range(2):
            if (sop >> half) & 1:
                if current is not None:
                    return self.error("%s: start in half %d of cycle %d inside the TLP started in cycle %d" % (
                        self.name, half, cycle, current["start"]))
                dw0 = (data >> (512 * half)) & 0xFFFFFFFF
                current = {"link": self.link, "start": cycle, "dw0": dw0, "beats": 0}
            elif current is None:
                # An empty half 0 is allowed only ahead of a start in half 1
                ends = (eop >> half) & 1
                if not ends and (half or sop):
                    continue
                if self.fresh and old is not None and half == 0:
                    action = "continues"
                    if ends:
                        action = "ends (nullify %s)" % ("set" if nullify & 1 else "clear")
                    return self.error("%s: first beat of link %d (cycle %d) %s the TLP %08x started in cycle %d "
                                      "on link %d" % (self.name, self.link, cycle, action, old["dw0"], old["start"],
                                                      old["link"]))
                if ends:
                    return self.error("%s: end in half %d of cycle %d without a start on link %d" % (
                        self.name, half, cycle, self.link))
                return self.error("%s: beat in cycle %d carries neither a start nor a TLP open on link %d" % (
                    self.name, cycle, self.link))
            if (eop >> half) & 1:
                current = None
        if not ready:
            return True

        # Take the beat
        self.fresh = False
        self.beats += 1
        if current is not None:
            current["beats"] += 1
        self.open = current
        return True

    def error(self, message):
        self.on_error(message)
        return False


class ReadyPattern:
    """Ready of a transmit port cycle by cycle, in one of a few shapes that stress a skid register.

    alternate is high every other cycle, one_in_three one cycle in three, pulse one cycle after each long stall,
    burst 2 to 9 cycles between short stalls, and random with the given probability.
    """

    KINDS = ("alternate", "one_in_three", "pulse", "burst", "random")

    def __init__(self, kind, stall=(20, 120), burst=(2, 9), gap=(1, 4), probability=0.5):
        if kind not in self.KINDS:
            raise ValueError("no ready pattern %r" % kind)
        self.kind = kind
        self.stall = stall
        self.burst = burst
        self.gap = gap
        self.probability = probability
        self.upcoming = []
        self.cycles = 0
        self.high = 0

    def __call__(self):
        if not self.upcoming:
            self.upcoming = self.refill()
        value = self.upcoming.pop(0)
        self.cycles += 1
        self.high += value
        return value

    def refill(self):
        if self.kind == "alternate":
            return [1, 0]
        if self.kind == "one_in_three":
            return [1, 0, 0]
        if self.kind == "pulse":
            return [0] * random.randint(*self.stall) + [1]
        if self.kind == "burst":
            return [1] * random.randint(*self.burst) + [0] * random.randint(*self.gap)
        return [int(random.random() < self.probability)]


class TxHandshake:
    """Valid and beat stability of one transmit stream while ready is low, and valid gaps inside a TLP.

    A cycle with link_up low, or the cycle after a hot_reset pulse, is down and may withdraw the beat. The cycle
    after one with link_up low or hot_reset high must offer no beat. gap_allowed(cycle) tells whether a posted
    write may still be waiting for its payload; without it every gap inside a write is accepted.
    """

    def __init__(self, name, on_error, gap_allowed=None):
        self.name = name
        self.on_error = on_error
        self.gap_allowed = gap_allowed
        self.counts = collections.Counter()
        self.reset()

    def reset(self):
        self.held = None
        self.open = None
        self.after_down = True
        self.pulse = False

    def sample(self, cycle, link_up, hot_reset, valid, ready, sop, eop, last, nullify, data):
        """Judge one cycle of the port; return False on a fault."""
        quiet = self.after_down
        self.after_down = not link_up or bool(hot_reset)
        down = not link_up or self.pulse
        self.pulse = bool(hot_reset)

        # Check the cycle after a down cycle
        if quiet and valid:
            return self.error("%s: beat offered in cycle %d, which follows a cycle with link_up low or hot_reset "
                              "high" % (self.name, cycle))
        if down:
            if self.held is not None:
                self.counts["beats withdrawn at a down"] += 1
            self.held = None
            self.open = None
            return True

        # Check a beat that waits for ready
        fields = self.content(sop, eop, last, nullify, data) if valid else None
        ok = True
        if self.held is not None:
            since, held, whole = self.held
            self.counts["stalled cycles checked"] += 1
            if not valid:
                ok = self.error("%s: valid withdrawn in cycle %d from the beat offered without ready since cycle %d"
                                % (self.name, cycle, since))
            elif fields != held:
                names = [name for name, seen, want in zip(("sop", "eop", "last_dw", "nullify", "data"), fields, held)
                         if seen != want]
                ok = self.error("%s: %s of the beat offered since cycle %d changed in cycle %d before ready" % (
                    self.name, " and ".join(names), since, cycle))
            elif (sop, eop, last, nullify, data) != whole:
                self.counts["bits outside the TLPs changed while stalled"] += 1
        if valid and not ready:
            if self.held is None or not ok:
                self.held = (cycle, fields, (sop, eop, last, nullify, data))
        else:
            self.held = None

        # Check a gap inside an open TLP
        if not valid and self.open is not None:
            self.counts["gap cycles inside a TLP"] += 1
            dw0 = self.open["dw0"]
            write = (dw0 >> 30) & 1 and (dw0 >> 24) & 0x1F == 0
            if not write:
                ok = self.error("%s: valid dropped in cycle %d inside TLP %08x started in cycle %d, which is not a "
                                "posted write" % (self.name, cycle, dw0, self.open["start"]))
            elif self.gap_allowed is not None and not self.gap_allowed(cycle):
                ok = self.error("%s: valid dropped in cycle %d inside write %08x started in cycle %d, whose payload "
                                "has arrived" % (self.name, cycle, dw0, self.open["start"]))

        # Follow the TLP open on the wire
        if valid and ready:
            self.counts["beats taken"] += 1
            for half in range(2):
                if (sop >> half) & 1:
                    self.open = {"start": cycle, "dw0": (data >> (512 * half)) & 0xFFFFFFFF}
                if (eop >> half) & 1:
                    self.open = None
        return ok

    def content(self, sop, eop, last, nullify, data):
        """Starts, ends, and per half the last-DW index, nullify and DWs that belong to a TLP."""
        used_last = used_nullify = used_data = 0
        inside = self.open is not None
        for half in range(2):
            if (sop >> half) & 1:
                inside = True
            if not inside:
                continue
            count = HALF_DW
            if (eop >> half) & 1:
                count = ((last >> (4 * half)) & 0xF) + 1
                used_last |= ((last >> (4 * half)) & 0xF) << (4 * half)
                used_nullify |= nullify & (1 << half)
                inside = False
            used_data |= (data >> (512 * half) & ((1 << (32 * count)) - 1)) << (512 * half)
        return sop, eop, used_last, used_nullify, used_data

    def error(self, message):
        self.on_error(message)
        return False
