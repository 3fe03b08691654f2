# Raw TLP helpers

import random

# Fmt and Type
FMT_3DW = 0
FMT_4DW = 1
FMT_3DW_D = 2
FMT_4DW_D = 3

TYPE_MEM = 0x00
TYPE_IO = 0x02
TYPE_CFG0 = 0x04
TYPE_CFG1 = 0x05
TYPE_CPL = 0x0A
TYPE_FADD = 0x0C
TYPE_MSG_RC = 0x10
TYPE_MSG_LOCAL = 0x14
TYPE_MSG_GATHER = 0x15

MSG_PME_TURN_OFF = 0x19
MSG_PME_TO_ACK = 0x1B
MSG_SET_SLOT_PWR = 0x50
MSG_VENDOR0 = 0x7E
MSG_VENDOR1 = 0x7F

CPL_SC = 0
CPL_UR = 1
CPL_CA = 4

ATTR_NS = 1
ATTR_RO = 2
ATTR_IDO = 4

P, NP, CPL = 0, 1, 2


class RawTlp:
    """A TLP as a list of 32-bit DWs (first wire byte in bits 31:24)."""

    def __init__(self, dws, nullify=False, tail_delay=0, origin="raw", note=""):
        self.dws = list(dws)
        self.nullify = nullify
        self.tail_delay = tail_delay
        self.origin = origin
        self.note = note
        self.first_beat_cycle = None
        self.done_cycle = None
        self.dropped_sop = False

    @property
    def fmt(self):
        return (self.dws[0] >> 29) & 7

    @property
    def type(self):
        return (self.dws[0] >> 24) & 0x1F

    @property
    def length(self):
        n = self.dws[0] & 0x3FF
        if self.has_data and n == 0:
            return 1024
        return n

    @property
    def has_data(self):
        return bool(self.fmt & 2)

    @property
    def hdr_dw(self):
        return 4 if self.fmt & 1 else 3

    def fc_class(self):
        return fc_class(self.dws[0])

    def data_credits(self):
        return (self.length + 3) // 4 if self.has_data else 0

    def payload(self):
        if not self.has_data:
            return []
        return self.dws[self.hdr_dw:self.hdr_dw + self.length]

    def __repr__(self):
        return "RawTlp(%s%s)" % (" ".join("%08x" % d for d in self.dws[:4]),
                                 " nullify" if self.nullify else "")


def fc_class(dw0):
    fmt = (dw0 >> 29) & 7
    typ = (dw0 >> 24) & 0x1F
    if typ in (TYPE_CPL, TYPE_CPL + 1):
        return CPL
    if typ & 0x18 == 0x10:
        return P
    if typ == TYPE_MEM and fmt & 2:
        return P
    return NP


def dw0(fmt, typ, length, tc=0, attr=0, td=0, ep=0, th=0, tag_hi=0):
    value = (fmt << 29) | (typ << 24) | (tc << 20) | ((length & 0x3FF))
    value |= ((attr >> 2) & 1) << 18
    value |= (th & 1) << 16 | (td & 1) << 15 | (ep & 1) << 14
    value |= (attr & 3) << 12
    value |= ((tag_hi >> 9) & 1) << 23 | ((tag_hi >> 8) & 1) << 19
    return value


def bytes_to_dws(data):
    return [int.from_bytes(data[4 * i:4 * i + 4], "big") for i in range(len(data) // 4)]


def dws_to_bytes(dws):
    return b"".join(d.to_bytes(4, "big") for d in dws)


def mem_write(addr, data, rid, tag=0, tc=0, attr=0, four_dw=None, ep=0, th=0, td=0):
    """Build MWr for byte address addr and byte string data."""
    first_pad = addr & 3
    total = first_pad + len(data)
    ndw = (total + 3) // 4
    padded = bytes(first_pad) + bytes(data) + bytes(ndw * 4 - total)
    fbe, lbe = byte_enables(addr, len(data))
    if four_dw is None:
        four_dw = addr >= 1 << 32
    fmt = FMT_4DW_D if four_dw else FMT_3DW_D
    hdr = [dw0(fmt, TYPE_MEM, ndw, tc, attr, td, ep, th, tag),
           (rid << 16) | ((tag & 0xFF) << 8) | (lbe << 4) | fbe]
    if four_dw:
        hdr += [(addr >> 32) & 0xFFFFFFFF, addr & 0xFFFFFFFC]
    else:
        hdr += [addr & 0xFFFFFFFC]
    dws = hdr + bytes_to_dws(padded)
    if td:
        dws.append(random.getrandbits(32))
    return RawTlp(dws)


def mem_read(addr, length, rid, tag, tc=0, attr=0, four_dw=None):
    first_pad = addr & 3
    ndw = (first_pad + length + 3) // 4
    fbe, lbe = byte_enables(addr, length)
    if four_dw is None:
        four_dw = addr >= 1 << 32
    fmt = FMT_4DW if four_dw else FMT_3DW
    hdr = [dw0(fmt, TYPE_MEM, ndw, tc, attr, tag_hi=tag),
           (rid << 16) | ((tag & 0xFF) << 8) | (lbe << 4) | fbe]
    if four_dw:
        hdr += [(addr >> 32) & 0xFFFFFFFF, addr & 0xFFFFFFFC]
    else:
        hdr += [addr & 0xFFFFFFFC]
    return RawTlp(hdr)


def message(code, rid, routing, data=None, tag=0, hi=0, lo=0):
    fmt = FMT_4DW_D if data else FMT_4DW
    length = len(data) if data else 0
    hdr = [dw0(fmt, 0x10 | routing, length),
           (rid << 16) | ((tag & 0xFF) << 8) | code, hi, lo]
    return RawTlp(hdr + list(data or []))


def byte_enables(addr, length):
    first_pad = addr & 3
    ndw = (first_pad + length + 3) // 4
    end = first_pad + length
    if ndw == 1:
        fbe = ((1 << length) - 1) << first_pad if length else 0
        return fbe & 0xF, 0
    fbe = (0xF << first_pad) & 0xF
    last_bytes = end - 4 * (ndw - 1)
    lbe = (1 << last_bytes) - 1
    return fbe, lbe


def parse(dws):
    """Decode the header fields that the scoreboard compares."""
    d0 = dws[0]
    fields = {
        "fmt": (d0 >> 29) & 7,
        "type": (d0 >> 24) & 0x1F,
        "tc": (d0 >> 20) & 7,
        "attr": ((d0 >> 12) & 3) | (((d0 >> 18) & 1) << 2),
        "th": (d0 >> 16) & 1,
        "td": (d0 >> 15) & 1,
        "ep": (d0 >> 14) & 1,
        "at": (d0 >> 10) & 3,
        "length": d0 & 0x3FF,
    }
    fmt, typ = fields["fmt"], fields["type"]
    if fmt & 2 and fields["length"] == 0:
        fields["length"] = 1024
    d1 = dws[1] if len(dws) > 1 else 0
    if typ in (TYPE_CPL, TYPE_CPL + 1):
        d2 = dws[2]
        fields.update(cid=d1 >> 16, status=(d1 >> 13) & 7, bcm=(d1 >> 12) & 1,
                      byte_count=d1 & 0xFFF, rid=d2 >> 16,
                      tag=((d2 >> 8) & 0xFF) | (((d0 >> 19) & 1) << 8) | (((d0 >> 23) & 1) << 9),
                      lower_address=d2 & 0x7F)
    else:
        fields.update(rid=d1 >> 16, tag=((d1 >> 8) & 0xFF) | (((d0 >> 19) & 1) << 8) | (((d0 >> 23) & 1) << 9),
                      last_be=(d1 >> 4) & 0xF, first_be=d1 & 0xF, code=d1 & 0xFF)
        if fmt & 1:
            fields["address"] = ((dws[2] << 32) | dws[3]) & ~3
            fields["ph"] = dws[3] & 3
        else:
            fields["address"] = dws[2] & ~3 if len(dws) > 2 else 0
            fields["ph"] = dws[2] & 3 if len(dws) > 2 else 0
    return fields


def completion(cid, status, rid, tag, byte_count, lower_address, data=None, tc=0, attr=0):
    fmt = FMT_3DW_D if data else FMT_3DW
    length = len(data) if data else 0
    hdr = [dw0(fmt, TYPE_CPL, length, tc, attr, tag_hi=tag),
           (cid << 16) | (status << 13) | (byte_count & 0xFFF),
           (rid << 16) | ((tag & 0xFF) << 8) | (lower_address & 0x7F)]
    return RawTlp(hdr + list(data or []))
