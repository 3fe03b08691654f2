# Read splitting and completion rules

from collections import namedtuple

SubRequest = namedtuple("SubRequest", "addr length_dw first_be last_be first_byte byte_count")
Piece = namedtuple("Piece", "first_byte byte_count_field lower_address length_dw")

SLOT_BYTES = 256
READ_BASE_ALIGN = 128
MAX_BYTE_COUNT = 4096


def _low_bit(be):
    return (be & -be).bit_length() - 1


def _high_bit(be):
    return be.bit_length() - 1


def byte_range(addr, length_dw, first_be, last_be):
    """First byte address and Byte Count of a memory read, by the PCIe rules."""
    dw_addr = addr & ~3
    length_dw = length_dw or 1024

    # Zero-length read
    if length_dw == 1 and first_be == 0:
        return dw_addr, 1

    # One DW, contiguous or not
    if length_dw == 1:
        low, high = _low_bit(first_be), _high_bit(first_be)
        return dw_addr + low, high - low + 1

    # Several DWs
    low, high = _low_bit(first_be), _high_bit(last_be)
    return dw_addr + low, 4 * length_dw - low - (3 - high)


def sub_requests(addr, length_dw, first_be, last_be, mrrs_bytes):
    """Cut a read at base + k * step, base the start rounded down to 128 bytes."""
    dw_addr = addr & ~3
    length_dw = length_dw or 1024
    end = dw_addr + 4 * length_dw
    step = min(SLOT_BYTES, mrrs_bytes)
    base = dw_addr & ~(READ_BASE_ALIGN - 1)

    # Find the cut points
    starts = [dw_addr]
    cut = base + step
    while cut < end:
        if cut > dw_addr:
            starts.append(cut)
        cut += step
    bounds = starts + [end]

    # Give each piece its byte enables
    result = []
    count = len(starts)
    for number in range(count):
        start, stop = bounds[number], bounds[number + 1]
        dws = (stop - start) // 4
        first, last = number == 0, number == count - 1
        head = first_be if first else 0xF
        tail = last_be if last else 0xF
        if dws == 1:
            sub_first, sub_last = (head if first else tail), 0
        else:
            sub_first, sub_last = head, tail
        first_byte, byte_count = byte_range(start, dws, sub_first, sub_last)
        result.append(SubRequest(start, dws, sub_first, sub_last, first_byte, byte_count))
    return result


def pieces(first_byte, byte_count, subs, requester_mps_bytes):
    """Completion pieces toward the requester, in address order."""
    chunk = min(requester_mps_bytes, SLOT_BYTES)
    end = first_byte + byte_count
    boundaries = sorted({sub.addr for sub in subs[1:]})

    result = []
    start = first_byte
    while start < end:
        # Cut at the next chunk multiple or sub-request boundary
        stop = min(end, (start // chunk + 1) * chunk)
        for boundary in boundaries:
            if start < boundary < stop:
                stop = boundary
                break
        remaining = end - start
        field = 0 if remaining == MAX_BYTE_COUNT else remaining
        length_dw = ((stop + 3) // 4) - (start // 4)
        result.append(Piece(start, field, start & 0x7F, length_dw))
        start = stop
    return result


def read_pieces(addr, length_dw, first_be, last_be, mrrs_bytes, requester_mps_bytes):
    """Sub-requests and completion pieces of one forwarded read."""
    subs = sub_requests(addr, length_dw, first_be, last_be, mrrs_bytes)
    first_byte, byte_count = byte_range(addr, length_dw, first_be, last_be)
    return subs, pieces(first_byte, byte_count, subs, requester_mps_bytes)


def piece_payload(piece, data_at):
    """Payload DWs of a piece, data_at(dw_address) giving the DW stored at that address."""
    first_dw = piece.first_byte & ~3
    return [data_at(first_dw + 4 * k) for k in range(piece.length_dw)]
