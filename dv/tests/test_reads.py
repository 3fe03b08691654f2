# Markab-NTB forwarded read tests

import random

import cocotb

from tb import tlp as T
from tb.bringup import (bring_up, finish, attach_memory, open_lookup_window, set_device_control, random_read,
                        random_write, host_bytes, window_span, BAR2_BASE, BAR4_BASE, ALLOWED_RIDS)
from tb.env import Env
from tb.peer import Responder
from tb.model import EVT_CPL_UNEXP

REQUESTERS = ALLOWED_RIDS[:3]
FIRST_RAW_TAG = 64
LAST_RAW_TAG = 1023
PEER_DELAY_CYCLES = 800
LINK_RATE_GBPS = 31.5
CYCLE_NS = 2.5
# Lookup-table segments left invalid on each side
INVALID = ((5, 77), (200,))

# Requester MPS and egress MRRS of each phase, per side (A, B)
PHASES = (
    {"mps": (512, 128), "mrrs": (512, 128)},
    {"mps": (128, 256), "mrrs": (256, 512)},
    {"mps": (256, 512), "mrrs": (128, 256)},
)


class Tags:
    """Hands out requester tags that are never reused within a test."""

    def __init__(self):
        self.next = {}

    def take(self, index, rid):
        tag = self.next.get((index, rid), FIRST_RAW_TAG)
        if tag > LAST_RAW_TAG:
            raise AssertionError("requester %04x of side %d ran out of tags" % (rid, index))
        self.next[(index, rid)] = tag + 1
        return tag


def credit_setup(env):
    """Finite completion header credits on both sides, so that CPLH can be starved."""
    for side in (env.a, env.b):
        side.tx_fc_init = [64, 1024, 32, 256, 32, 0]
        side.tx_fc_inf = (False, False, False, False, False, True)


async def read_setup(env, mps=(512, 128)):
    attach_memory(env)
    credit_setup(env)
    await bring_up(env, mps=tuple(size.bit_length() - 8 for size in mps))
    for index in range(2):
        await open_lookup_window(env, index, invalid=INVALID[index])


async def apply_phase(env, phase):
    for index in range(2):
        await set_device_control(env, index, mps=phase["mps"][index], mrrs=phase["mrrs"][index])
    env.log.info("requester MPS A %d B %d, egress MRRS A %d B %d", *(phase["mps"] + phase["mrrs"]))


async def host_read(env, index, window, offset, length):
    """Read through a window with the root complex's own tag and check what it gets back."""
    side = (env.a, env.b)[index]
    base, span = window_span(env, index, window)
    address = base + offset
    function = env.model.function[index]
    translated = function.translate(window, address)
    expected = host_bytes(env, 1 - index, translated, max(length, 1))
    completions = await side.rc_read(address, length)
    check_host_completions(env, side.name, address, length, completions, expected, function.mps_bytes())


def check_host_completions(env, name, address, length, completions, expected, mps):
    """Byte Count, Lower Address, sizes and data of the completions a root complex collected."""
    what = "%s: host read of %d bytes at %#x" % (name, length, address)
    if not completions:
        env.fail("%s got no completion" % what)
        return
    remaining = max(length, 1)
    lower = address & (0x7F if length else 0x7C)
    data = bytearray()
    for number, cpl in enumerate(completions):
        env.check(cpl.status == 0, "%s: completion %d has status %d" % (what, number, cpl.status))
        byte_count = cpl.byte_count or 4096
        env.check(byte_count == remaining, "%s: completion %d Byte Count %d, expected %d" % (
            what, number, byte_count, remaining))
        env.check(cpl.lower_address == lower, "%s: completion %d Lower Address %#x, expected %#x" % (
            what, number, cpl.lower_address, lower))
        env.check(4 * cpl.length <= mps, "%s: completion %d of %d DW exceeds MPS %d" % (what, number, cpl.length, mps))
        carried = min(remaining, 4 * cpl.length - (lower & 3))
        last = number == len(completions) - 1
        if not last:
            env.check((lower + carried) % 128 == 0, "%s: completion %d ends off a 128-byte boundary" % (what, number))
        data += cpl.get_data()[lower & 3:(lower & 3) + carried]
        remaining -= carried
        lower = (lower + carried) & 0x7F
    env.check(remaining == 0, "%s: %d bytes never arrived" % (what, remaining))
    if length and expected is not None:
        env.check(bytes(data[:length]) == expected[:length], "%s returned wrong data" % what)
    env.cover["host read checked"] += 1


async def starve_weather(env, stop, cycles=(150, 600)):
    """Starve one credit class on one side at a time, then release it."""
    while not stop():
        side = random.choice((env.a, env.b))
        index = random.choice((0, 2, 4))
        side.tx.mode[index] = "starve"
        await env.cycles(random.randint(*cycles))
        side.tx.mode[index] = "free"
        side.tx.release(index)
        await env.cycles(random.randint(*cycles))


async def read_traffic(env, tags, count, write_count, host_reads, max_bytes=4096):
    """Random reads from three requesters and the root complex on both sides, with writes in between."""
    tasks = []
    for number in range(count):
        for index in range(2):
            side = (env.a, env.b)[index]
            rid = random.choice(REQUESTERS)
            side.inject(random_read(env, index, rid, tags.take(index, rid), max_bytes=max_bytes))
            if number < write_count:
                side.inject(random_write(index, max_bytes=(env.model.function[index].mps_bytes())))
        if number < host_reads:
            for index in range(2):
                window = random.choice((1, 2, 4))
                span = window_span(env, index, window)[1]
                length = random.choice((0, 1, 4, 64, 200, 512, 1000, 4096))
                page = random.randrange(0, span, 0x1000)
                if window == 1:
                    page = random.choice([segment << 12 for segment in range(256) if segment not in INVALID[index]])
                offset = page + (random.randrange(0, 0x1000 - length) if length < 0x1000 else 0)
                tasks.append(cocotb.start_soon(host_read(env, index, window, offset, length)))
        if number % 16 == 15:
            await env.cycles(random.randint(0, 200))
    return tasks


@cocotb.test()
async def test_read_random(dut):
    """Random reads and writes both ways through all three windows, three MPS and MRRS settings."""
    env = Env(dut, watchdog=400000)
    await read_setup(env)
    tags = Tags()
    env.a.cpl_delay = (0, 300)
    env.b.cpl_delay = (0, 300)
    env.a.cpl_split_rcb = 128
    env.b.cpl_split_rcb = 64
    for number, phase in enumerate(PHASES):
        env.log.info("phase %d", number + 1)
        await apply_phase(env, phase)
        tasks = await read_traffic(env, tags, 120, 60, 6)
        for task in tasks:
            await task
        await env.quiesce(max_cycles=60000)
        env.log.info("phase %d done, %d reads forwarded so far", number + 1,
                     env.cover["outcome read"])
    await finish(env)


@cocotb.test()
async def test_read_credit_weather(dut):
    """Reads and writes while PH, NPH and CPLH are starved and released on random sides."""
    env = Env(dut, watchdog=400000)
    await read_setup(env, mps=(256, 256))
    tags = Tags()
    env.a.cpl_delay = (0, 200)
    env.b.cpl_delay = (0, 200)
    done = []
    weather = cocotb.start_soon(starve_weather(env, lambda: bool(done)))
    tasks = await read_traffic(env, tags, 150, 120, 6, max_bytes=1024)
    for task in tasks:
        await task
    done.append(True)
    await weather
    for side in (env.a, env.b):
        for index in range(6):
            side.tx.mode[index] = "free"
            side.tx.release(index)
    await env.quiesce(max_cycles=60000)
    await finish(env)


@cocotb.test()
async def test_read_starvation(dut):
    """Posted writes pass reads held by starved NPH and completions held by starved CPLH."""
    env = Env(dut, watchdog=200000)
    await read_setup(env, mps=(256, 256))
    tags = Tags()
    board = env.scoreboard

    env.log.info("starving NPH on side b with reads from a queued")
    env.b.tx.mode[2] = "starve"
    env.b.tx.release(2)
    env.b.tx.limit[2] = env.b.tx.consumed[2]
    for number in range(24):
        env.a.inject(random_read(env, 0, 0x0100, tags.take(0, 0x0100), window=2, size=256))
    await env.cycles(300)
    for number in range(40):
        env.a.inject(random_write(0, max_bytes=256))
    await env.wait_for(lambda: not board.posted[1] and env.a.rx.idle(), 8000,
                       "writes toward b to pass reads held by NPH")
    held = sum(1 for sub in board.requests[1] if not sub.optional)
    env.log.info("writes passed with %d sub-requests held", held)
    env.check(held > 0, "no sub-request waited while NPH was starved")
    env.b.tx.limit[2] = (env.b.tx.consumed[2] + env.b.tx_fc_init[2]) % 256
    env.b.tx.mode[2] = "free"
    await env.quiesce(max_cycles=20000)

    env.log.info("starving CPLH on side a with completions toward a waiting")
    env.a.tx.mode[4] = "starve"
    env.a.tx.release(4)
    env.a.tx.limit[4] = env.a.tx.consumed[4]
    for number in range(24):
        env.a.inject(random_read(env, 0, 0x0208, tags.take(0, 0x0208), window=4, size=128))
    await env.wait_for(lambda: not board.requests[1] and not env.model.reads.by_tag[1], 20000,
                       "the peer to answer every sub-request")
    await env.cycles(200)
    for number in range(40):
        env.b.inject(random_write(1, max_bytes=256))
    await env.wait_for(lambda: not board.posted[0] and env.b.rx.idle(), 8000,
                       "writes toward a to pass completions held by CPLH")
    waiting = len(board.local[0])
    env.log.info("writes passed with %d completions held", waiting)
    env.check(waiting > 0, "no completion waited while CPLH was starved")
    env.a.tx.limit[4] = (env.a.tx.consumed[4] + env.a.tx_fc_init[4]) % 256
    env.a.tx.mode[4] = "free"
    await finish(env)


@cocotb.test()
async def test_read_errors(dut):
    """Peer answers with UR, CA, CRS, poisoned data and stray completions, in both completion modes."""
    env = Env(dut, watchdog=300000)
    await read_setup(env, mps=(256, 256))
    tags = Tags()
    faults = ("ur", "ca", "crs", "poison", "unexpected")

    def fault(raw):
        return random.choice(faults) if random.random() < 0.15 else None

    responders = [Responder(env, env.a, delay=(0, 300), mps=256, fault=fault),
                  Responder(env, env.b, delay=(0, 300), mps=256, rcb=128, fault=fault)]
    for mode in (0, 3, 1):
        env.log.info("CPL_MODE %d", mode)
        await env.a.apb.write(0x108, mode)
        await env.a.apb.read(0x108)
        await read_traffic(env, tags, 80, 30, 0, max_bytes=2048)
        await env.quiesce(max_cycles=60000)
    for responder in responders:
        env.log.info("side %s peer answered %d completions, faults %d", responder.side.name, responder.answered,
                     len(responder.faults))
        responder.stop()
    env.log.info("unexpected completions: a %d, b %d", env.model.counters[0][EVT_CPL_UNEXP],
                 env.model.counters[1][EVT_CPL_UNEXP])
    await finish(env)


@cocotb.test()
async def test_read_latency(dut):
    """64-byte read, empty queues: first ingress beat to the first egress beat of its sub-request."""
    env = Env(dut, watchdog=60000)
    await read_setup(env, mps=(256, 256))
    board = env.scoreboard
    results = []
    for number in range(8):
        index = number % 2
        side = (env.a, env.b)[index]
        side.inject(T.mem_read(BAR2_BASE[index] + 0x1000 + 0x40 * number, 64, rid=0x0100, tag=FIRST_RAW_TAG + number))
        await env.quiesce()
        results.append(board.read_latency[-1])
    env.log.info("64-byte read latency in cycles: %s", results)
    env.log.info("MEASURED read latency %d cycles, first ingress beat to first sub-request beat (reported, no target)",
                 max(results))
    await finish(env)


@cocotb.test()
async def test_read_throughput(dut):
    """512-byte reads from A, up to 128 outstanding, with a peer that answers after 2 us."""
    env = Env(dut, watchdog=80000)
    await read_setup(env, mps=(256, 512))
    board = env.scoreboard
    responder = Responder(env, env.b, delay=(PEER_DELAY_CYCLES, PEER_DELAY_CYCLES), rcb=128, mps=512)
    count = 640
    for number in range(count):
        rid = REQUESTERS[number % 3]
        env.a.inject(T.mem_read(BAR2_BASE[0] + 0x200 * (number % 2048), 512, rid=rid,
                                tag=FIRST_RAW_TAG + number // 3))
    peak = [0]

    def track(cycle):
        peak[0] = max(peak[0], len(board.tags[1]))
    env.hooks.append(track)
    await env.quiesce(max_cycles=60000)
    env.hooks.remove(track)
    responder.stop()
    cycles = board.cpl_last[0] - board.cpl_first[0] + 1
    rate = board.cpl_bytes[0] / (cycles * CYCLE_NS)
    env.log.info("at most %d sub-requests outstanding on b", peak[0])
    env.log.info("MEASURED read completions toward A: %d bytes in %d cycles, %.1f GB/s (target %.1f)",
                 board.cpl_bytes[0], cycles, rate, LINK_RATE_GBPS)
    env.check(rate >= LINK_RATE_GBPS, "completion throughput %.1f GB/s is below %.1f GB/s" % (rate, LINK_RATE_GBPS))
    await finish(env)


@cocotb.test()
async def test_write_throughput_with_reads(dut):
    """256-byte writes both ways at once with 64-byte reads from both sides alongside (target 32 GB/s each)."""
    env = Env(dut, watchdog=80000)
    await read_setup(env, mps=(256, 256))
    tags = Tags()
    count = 240
    reads = 0

    # Queue the writes with one read from each side after every eighth write
    for number in range(count):
        env.a.inject(T.mem_write(BAR2_BASE[0] + 0x100 * (number % 4096), bytes([number & 0xFF]) * 256, rid=0x0100))
        env.b.inject(T.mem_write(BAR4_BASE[1] + 0x100 * (number % 4096), bytes([~number & 0xFF]) * 256, rid=0x0208))
        if number % 8 == 0:
            for index, side in enumerate((env.a, env.b)):
                rid = REQUESTERS[(number // 8) % len(REQUESTERS)]
                base = (BAR2_BASE[0], BAR4_BASE[1])[index]
                side.inject(T.mem_read(base + 0x8_0000 + 0x40 * number, 64, rid=rid, tag=tags.take(index, rid)))
                reads += 1
    await env.quiesce(max_cycles=30000)

    # Measure the posted payload of each direction
    board = env.scoreboard
    env.log.info("%d reads ran alongside, %d completion bytes toward A and %d toward B", reads, board.cpl_bytes[0],
                 board.cpl_bytes[1])
    env.check(board.cpl_bytes[0] > 0 and board.cpl_bytes[1] > 0, "no read completed alongside the writes")
    for index, name in ((1, "A2B"), (0, "B2A")):
        cycles = board.last_cycle[index] - board.first_cycle[index] + 1
        rate = board.payload_bytes[index] / (cycles * CYCLE_NS)
        env.log.info("MEASURED %s with reads alongside: %d bytes in %d cycles, %.1f GB/s (target 32)", name,
                     board.payload_bytes[index], cycles, rate)
        env.check(rate >= 32.0, "%s throughput %.1f GB/s with reads alongside is below 32 GB/s" % (name, rate))
    await finish(env)
