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


# Timeouts, quarantine and failed reads

TICK_CYCLES = 16
TICKS_PER_US = 25
CYCLES_PER_US = 400
ANSWER_SLACK_CYCLES = 2 * CYCLES_PER_US
# One sweep round of 256 cycles and 5 cycles of pipeline
HANDOVER_CYCLES = 261
CPL_TIMEOUT_RANGE = (10, 64000)
STATUS_SC = 0
STATUS_CA = 4
ALL_ONES = 0xFFFFFFFF

Answer = namedtuple("Answer", "status first_byte byte_count_field lower_address length_dw all_ones")


def clamp_timeout(microseconds):
    return min(max(microseconds, CPL_TIMEOUT_RANGE[0]), CPL_TIMEOUT_RANGE[1])


def timeout_ticks(microseconds):
    """Ticks of 16 cycles that must pass, more than which fail a read: CPL_TIMEOUT * 25."""
    return clamp_timeout(microseconds) * TICKS_PER_US


def failure_cycles(microseconds):
    """Earliest and latest cycle, after the read's stamp cycle, at which its tick count runs out.

    The tick phase is unknown, so a read stamped in the last cycle of a tick runs out one cycle after
    the timeout, and one stamped in the first cycle runs out a whole tick after it.
    """
    ticks = timeout_ticks(microseconds)
    return ticks * TICK_CYCLES + 1, (ticks + 1) * TICK_CYCLES


def answer_window(arrival, microseconds):
    """First and last cycle in which the first beat of a timed-out read's answer may leave."""
    start = arrival + clamp_timeout(microseconds) * CYCLES_PER_US
    return start, start + ANSWER_SLACK_CYCLES


def quarantine_window(entered, microseconds):
    """First and last cycle at which a tag that entered quarantine in cycle entered may be free."""
    period = microseconds * CYCLES_PER_US
    return entered + period, entered + 2 * period


def failed_read_answer(addr, length_dw, first_be, last_be, mrrs_bytes, requester_mps_bytes, failed, all_ones_mode,
                       status=STATUS_CA):
    """Answer of a read whose sub-requests numbered in failed did not complete.

    In completer-abort mode the pieces of the sub-requests before the first failed one are followed by one
    completion with the failure status, the remaining Byte Count and the Lower Address of the failed
    sub-request's first byte. In all-ones mode every piece is sent and those of failed sub-requests carry
    all ones.
    """
    subs, cut = read_pieces(addr, length_dw, first_be, last_be, mrrs_bytes, requester_mps_bytes)
    first_byte, byte_count = byte_range(addr, length_dw, first_be, last_be)
    end = first_byte + byte_count
    result = []
    for piece in cut:
        owner = max(number for number, sub in enumerate(subs) if sub.first_byte <= piece.first_byte)
        if owner in failed and not all_ones_mode:
            sub = subs[owner]
            result.append(Answer(status, sub.first_byte, (end - sub.first_byte) % MAX_BYTE_COUNT,
                                 sub.first_byte & 0x7F, 0, False))
            return result
        result.append(Answer(STATUS_SC, piece.first_byte, piece.byte_count_field, piece.lower_address,
                             piece.length_dw, owner in failed))
    return result


def answer_without_tags(addr, length_dw, first_be, last_be, requester_mps_bytes, all_ones_mode):
    """Answer of a read that never got tags: one CA with the full Byte Count, or all ones cut like data."""
    first_byte, byte_count = byte_range(addr, length_dw, first_be, last_be)
    if not all_ones_mode:
        return [Answer(STATUS_CA, first_byte, byte_count % MAX_BYTE_COUNT, first_byte & 0x7F, 0, False)]
    # Without sub-requests only the requester's MPS cuts the answer
    return [Answer(STATUS_SC, piece.first_byte, piece.byte_count_field, piece.lower_address, piece.length_dw, True)
            for piece in pieces(first_byte, byte_count, [], requester_mps_bytes)]
