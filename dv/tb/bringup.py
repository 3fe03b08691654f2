# Bridge bring-up and common test steps

import random

from cocotb.triggers import Event
from cocotbext.axi.address_space import MemoryRegion
from cocotbext.pcie.core.utils import PcieId

from . import tlp as T
from .model import INIT_ADVERTISEMENT, EVENT_NAMES, CAP_EXP

DEVICE = PcieId(1, 0, 0)
VID_DID = (0x0A5A10EE, 0x0B5B10EE)
SUBSYS = (0x11111AAA, 0x22222BBB)
CLASS_REV = (0x05800001, 0x05800002)
LINK_STATUS = (0x085, 0x045)
SIZES = {"bar1": 20, "bar2": 20, "bar4": 24}

# Window placement chosen so that each side has a 3-DW and a 4-DW ingress window
BAR2_BASE = (0x4000_0000, 0x5000_0000)
BAR4_BASE = (0x0000_0020_0000_0000, 0x0000_0030_0000_0000)
XLAT2 = (0x0000_0042_0000_0000, 0x0000_0052_0000_0000)
XLAT4 = (0x0000_0000_6000_0000, 0x0000_0000_7000_0000)
ALLOWED_RIDS = (0x0100, 0x0208, 0x1F00, 0x0000)


async def program_ids(env):
    """Write identifiers and BAR sizes over APB before enumeration."""
    for index in range(2):
        apb = (env.a.apb, env.b.apb)[index]
        base = 0x40 * index
        await apb.write(0x10 + base, VID_DID[index])
        await apb.write(0x14 + base, SUBSYS[index])
        await apb.write(0x18 + base, CLASS_REV[index])
        await apb.write(0x1C + base, SIZES["bar1"])
        await apb.write(0x20 + base, SIZES["bar2"])
        await apb.write(0x24 + base, SIZES["bar4"])
        await apb.write(0x28 + base, LINK_STATUS[index])


async def bring_up(env, mps=(2, 0), enumerate_sides=True, windows=True):
    """Reset, program, link up, enumerate and open both direct windows."""
    env.log.info("bring-up: reset and APB identities")
    env.a.attach_rc(mps[0])
    env.b.attach_rc(mps[1])
    await env.start()
    await program_ids(env)
    env.log.info("bring-up: link up")
    await env.link_up()
    for side in (env.a, env.b):
        env.check(side.init_values == INIT_ADVERTISEMENT,
                  "%s: initial advertisement %s, expected %s" % (side.name, side.init_values, INIT_ADVERTISEMENT))
    if not enumerate_sides:
        return
    for side in (env.a, env.b):
        env.log.info("bring-up: enumerating side %s", side.name)
        await side.rc.enumerate(timeout=20, timeout_unit="us")
        device = side.rc.find_device(DEVICE)
        env.check(device is not None, "%s: root complex did not find the function" % side.name)
        await device.enable_device()
        await device.set_master()
        side.device = device
    if windows:
        await open_windows(env)


def bar0(env, index):
    return env.model.function[index].bar_base(0)


async def config_write(env, index, offset, value):
    side = (env.a, env.b)[index]
    await side.rc.config_write_dword(DEVICE, offset, value, timeout=20, timeout_unit="us")


async def config_read(env, index, offset):
    side = (env.a, env.b)[index]
    return await side.rc.config_read_dword(DEVICE, offset, timeout=20, timeout_unit="us")


async def bar0_write(env, index, offset, value):
    side = (env.a, env.b)[index]
    await side.rc.mem_write_dword(bar0(env, index) + offset, value)


async def bar0_read(env, index, offset):
    side = (env.a, env.b)[index]
    return await side.rc.mem_read_dword(bar0(env, index) + offset, timeout=20, timeout_unit="us")


async def open_windows(env, rids=ALLOWED_RIDS, indices=(0, 1)):
    """Place BAR2 and BAR4, set translation and allow lists and enable both direct windows."""
    for index in indices:
        env.log.info("bring-up: windows of side %s", "ab"[index])
        await config_write(env, index, 0x18, BAR2_BASE[index] & 0xFFFFFFFF)
        await config_write(env, index, 0x1C, BAR2_BASE[index] >> 32)
        await config_write(env, index, 0x20, BAR4_BASE[index] & 0xFFFFFFFF)
        await config_write(env, index, 0x24, BAR4_BASE[index] >> 32)
        await bar0_write(env, index, 0x10, XLAT2[index] & 0xFFFFFFFF)
        await bar0_write(env, index, 0x14, XLAT2[index] >> 32)
        await bar0_write(env, index, 0x18, XLAT4[index] & 0xFFFFFFFF)
        await bar0_write(env, index, 0x1C, XLAT4[index] >> 32)
        for slot, rid in enumerate(rids):
            await bar0_write(env, index, 0x180 + 4 * slot, (1 << 31) | rid)
            await bar0_write(env, index, 0x200 + 4 * slot, (1 << 31) | rid)
        await bar0_write(env, index, 0x004, 0x6)
        value = await bar0_read(env, index, 0x004)
        env.check(value == 0x6, "side %s: WIN_CTRL reads 0x%x" % ("ab"[index], value))


def random_write(index, window=None, max_bytes=512, rids=ALLOWED_RIDS, attr=None, size=None):
    """A random posted write into one of side index's direct windows."""
    window = window or random.choice((2, 4))
    base = BAR2_BASE[index] if window == 2 else BAR4_BASE[index]
    span = 1 << SIZES["bar%d" % window]
    if size is None:
        size = random.choice((random.randint(1, 16), random.randint(1, max_bytes), max_bytes, 64, 256))
    size = min(size, max_bytes)
    while True:
        offset = random.randrange(0, span - size)
        if random.random() < 0.5:
            offset &= ~3
        first_dw = offset & ~3
        ndw = ((offset & 3) + size + 3) // 4
        if (first_dw & 0xFFF) + 4 * ndw <= 0x1000 and 4 * ndw <= max_bytes:
            break
    data = bytes(random.getrandbits(8) for _ in range(size))
    if attr is None:
        attr = random.choice((0, 0, T.ATTR_RO, T.ATTR_NS, T.ATTR_IDO | T.ATTR_RO))
    return T.mem_write(base + offset, data, rid=random.choice(rids), tc=random.randint(0, 7), attr=attr)


def lut_write(env, index, segment=None, max_bytes=512, rids=ALLOWED_RIDS, size=None, data=None):
    """A random posted write into one segment of side index's lookup-table window."""
    base, span = window_span(env, index, 1)
    segment_size = span >> 8
    if segment is None:
        segment = random.randrange(256)
    if data is None:
        if size is None:
            size = random.choice((random.randint(1, 16), random.randint(1, max_bytes), max_bytes, 64))
        size = min(size, max_bytes)
        data = bytes(random.getrandbits(8) for _ in range(size))
    size = len(data)
    while True:
        offset = random.randrange(0, segment_size - size)
        if random.random() < 0.5:
            offset &= ~3
        first_dw = offset & ~3
        ndw = ((offset & 3) + size + 3) // 4
        if (first_dw & 0xFFF) + 4 * ndw <= 0x1000 and 4 * ndw <= max_bytes:
            break
    attr = random.choice((0, 0, T.ATTR_RO, T.ATTR_NS))
    return T.mem_write(base + segment * segment_size + offset, data, rid=random.choice(rids),
                       tc=random.randint(0, 7), attr=attr)


async def read_counters(env):
    """Read every counter and both logs of both sides over APB (checked against the model)."""
    for index in range(2):
        base = 0x100 * index
        for event in range(16):
            await env.a.apb.read(0x280 + base + 4 * event)
        for offset in range(0x200, 0x228, 4):
            await env.b.apb.read(offset + base)


async def read_raw(env, address):
    """Read an APB register without comparing it to the model."""
    item = {"write": False, "addr": address, "data": 0, "strb": 0, "nocheck": True,
            "event": Event(), "rdata": None, "slverr": None}
    env.a.apb.queue.append(item)
    await item["event"].wait()
    return item["rdata"], item["slverr"]


def counter(env, index, event):
    return env.model.counters[index][event]


def describe_counters(env):
    parts = []
    for index in range(2):
        values = ["%s=%d" % (EVENT_NAMES[i], v) for i, v in enumerate(env.model.counters[index]) if v]
        parts.append("%s: %s" % ("ab"[index], ", ".join(values) or "none"))
    return "; ".join(parts)


async def finish(env, check_credits=True):
    """Wait for quiescence, compare counters, logs and credits, and report."""
    await env.quiesce()
    await read_counters(env)
    if check_credits:
        for side in (env.a, env.b):
            outstanding = side.outstanding_credits()
            env.check(outstanding == [0, 0, 0, 0],
                      "%s: credits not returned at quiescence (PH, PD, NPH, NPD) %s" % (side.name, outstanding))
    env.log.info("counters %s", describe_counters(env))
    env.log.info("egress matched a %d, b %d", env.scoreboard.matched[0], env.scoreboard.matched[1])
    env.finish()


def attach_memory(env, seed=7):
    """Give each host memory behind the peer's direct windows, filled with random bytes."""
    generator = random.Random(seed)
    for index in range(2):
        host = (env.b, env.a)[index]
        host.host_memory = []
        for base, bits in ((XLAT2[index], SIZES["bar2"]), (XLAT4[index], SIZES["bar4"])):
            region = MemoryRegion(1 << bits)
            region.mem[:] = generator.randbytes(1 << bits)
            host.host_memory.append((base, region))


def host_bytes(env, index, address, length):
    """Bytes that host index holds at address, or None outside its memory."""
    for base, region in (env.a, env.b)[index].host_memory:
        if base <= address and address + length <= base + region.size:
            return bytes(region.mem[address - base:address - base + length])
    return None


async def open_lookup_window(env, index, invalid=(), rids=ALLOWED_RIDS):
    """Map the 256 segments of function index's BAR1 onto random 4 KiB pages of the other host's memory."""
    generator = random.Random(11 + index)
    pages = generator.sample(range(1 << (SIZES["bar4"] - 12)), 192) + \
        generator.sample(range(1 << (SIZES["bar2"] - 12)), 64)
    targets = [XLAT4[index] + (page << 12) for page in pages[:192]] + \
        [XLAT2[index] + (page << 12) for page in pages[192:]]
    generator.shuffle(targets)
    for segment, target in enumerate(targets):
        valid = 0 if segment in invalid else 1
        await bar0_write(env, index, 0x800 + 8 * segment, (target & 0xFFFFF000) | valid)
        await bar0_write(env, index, 0x804 + 8 * segment, target >> 32)
    for slot, rid in enumerate(rids):
        await bar0_write(env, index, 0x100 + 4 * slot, (1 << 31) | rid)
    control = await bar0_read(env, index, 0x004)
    await bar0_write(env, index, 0x004, control | 1)
    await bar0_read(env, index, 0x004)
    return targets


async def set_device_control(env, index, mps=None, mrrs=None):
    """Program Max Payload Size and Max Read Request Size in bytes; the host's own MPS follows."""
    # Start from the model's Device Control, because Device Status shares the DW and is not modelled.
    value = env.model.function[index].devctl
    rc = (env.a, env.b)[index].rc
    if mps is not None:
        code = mps.bit_length() - 8
        value = (value & ~(7 << 5)) | (code << 5)
        # Send no larger TLP until the write has completed, because the old MPS may still be checked until then
        rc.max_payload_size = min(rc.max_payload_size, code)
    if mrrs is not None:
        value = (value & ~(7 << 12)) | ((mrrs.bit_length() - 8) << 12)
    await config_write(env, index, CAP_EXP + 0x08, value & 0xFFFF)
    if mps is not None:
        rc.max_payload_size = code


def window_span(env, index, window):
    """Base and size of window 1, 2 or 4 of function index as placed now."""
    function = env.model.function[index]
    return function.bar_base(window), 1 << function.bar_size(window)


def random_read(env, index, rid, tag, window=None, size=None, max_bytes=4096):
    """A random memory read through one of side index's windows, at random alignment and byte enables."""
    window = window or random.choice((1, 2, 4))
    base, span = window_span(env, index, window)
    kind = random.random()
    tc = random.randint(0, 7)
    attr = random.choice((0, 0, T.ATTR_RO, T.ATTR_NS, T.ATTR_IDO, T.ATTR_RO | T.ATTR_NS))

    # Zero-length and non-contiguous byte enables
    if kind < 0.04:
        address = base + random.randrange(0, span, 4)
        return mem_read_be(address, 1, 0, 0, rid, tag, tc, attr)
    if kind < 0.08:
        address = base + random.randrange(0, span, 4)
        return mem_read_be(address, 1, random.choice((0x5, 0x6, 0x9, 0xA, 0xB, 0xD)), 0, rid, tag, tc, attr)
    if kind < 0.12:
        address = base + random.randrange(0, span, 8)
        return mem_read_be(address, 2, random.choice((0x5, 0xA, 0x9, 0x4)), random.choice((0x5, 0xA, 0x3, 0x2)),
                           rid, tag, tc, attr)

    # Contiguous bytes that stay inside one 4 KiB page
    if size is None:
        size = random.choice((random.randint(1, 16), random.randint(1, 256), random.randint(1, max_bytes),
                              64, 512, max_bytes))
    size = min(size, max_bytes)
    offset = random.randrange(0, span)
    if random.random() < 0.4:
        offset &= ~0x3F
    room = 0x1000 - (offset & 0xFFF)
    size = min(size, room)
    return T.mem_read(base + offset, size, rid=rid, tag=tag, tc=tc, attr=attr)


def mem_read_be(address, length, first_be, last_be, rid, tag, tc=0, attr=0):
    """Memory read with the byte enables given as they are."""
    four_dw = address >= 1 << 32
    header = [T.dw0(T.FMT_4DW if four_dw else T.FMT_3DW, T.TYPE_MEM, length, tc, attr, tag_hi=tag),
              (rid << 16) | ((tag & 0xFF) << 8) | (last_be << 4) | first_be]
    header += [address >> 32, address & 0xFFFFFFFC] if four_dw else [address & 0xFFFFFFFC]
    return T.RawTlp(header)
