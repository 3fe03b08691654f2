# Hot reset and link-down with requests in flight

import random

import cocotb
from cocotb.triggers import Event

from tb import tlp as T
from tb.bringup import (bar0, config_read, config_write, finish, read_counters, set_device_control, BAR2_BASE,
                        BAR4_BASE, XLAT2, XLAT4, ALLOWED_RIDS, DEVICE)
from tb.contain import (check_idle_occupancy, contain_setup, counter_raw, occupancy, take_down, Answers, CMD_BUS_MASTER,
                        CMD_MEMORY)
from tb.env import Env
from tb.model import (CAP_EXP, CAP_MSIX, EVT_RX_OVERFLOW, EVT_UR, PD_MAX, PD_MIN, PD_RES, PH_MAX, PH_MIN, PH_RES,
                      swap32)

DOWN = 1
SURVIVOR = 0
ROUNDS = 3
BURST_REQUESTS = 48
RAW_TAG_BASE = 0x80
TAGS_PER_ROUND = 40
APB_NOISE = 40
SPAD = 0x500
PEER_SPAD = 0x540
SPAD_COUNT = 16
APB_BAR0 = (0x4000, 0x8000)
BRIDGE_ID = 0x0000
CMD_PARITY = 1 << 6
CMD_SERR = 1 << 8
CMD_INT_DISABLE = 1 << 10
DEVCTL_UR_REPORTING = 1 << 3
DEVCTL_RELAXED = 1 << 4
MSIX_FUNCTION_MASK = 1 << 30
CREDIT_ROUNDS = 4
CREDIT_WRITES = 62
CREDIT_WRITE_BYTES = 32
CREDIT_SIZES = (16, 32, 32, 32, 64, 112)
CYCLES_PER_US = 400


def config_write_raw(bus, offset, value, tag, first_be=0xF):
    """Type 0 configuration write from requester 0000h as raw stimulus."""
    return T.RawTlp([T.dw0(T.FMT_3DW_D, T.TYPE_CFG0, 1), (tag << 8) | first_be, (bus << 24) | (offset & 0xFFC),
                     swap32(value)])


def config_read_raw(bus, offset, tag):
    return T.RawTlp([T.dw0(T.FMT_3DW, T.TYPE_CFG0, 1), (tag << 8) | 0xF, (bus << 24) | (offset & 0xFFC)])


def bar0_write_raw(base, offset, value):
    return T.mem_write(base + offset, value.to_bytes(4, "little"), rid=0x0000)


def bar0_read_raw(base, offset, tag):
    return T.mem_read(base + offset, 4, rid=0x0000, tag=tag)


def window_write(index, size=None, aligned=False):
    """A short posted write through one of side index's direct windows toward the other host."""
    base = random.choice((BAR2_BASE, BAR4_BASE))[index]
    size = size or random.choice((4, 8, 16, 32, 48))
    offset = random.randrange(0, 1 << 20, 64 if aligned else 4)
    data = bytes(random.getrandbits(8) for _ in range(size))
    return T.mem_write(base + offset, data, rid=random.choice(ALLOWED_RIDS), attr=0)


def old_link_burst(env, round_number):
    """Configuration requests, BAR0 reads and writes and window writes of one link, in random order."""
    function = env.model.function[DOWN]
    bus = function.bus
    base = bar0(env, DOWN)
    tags = iter(range(RAW_TAG_BASE + TAGS_PER_ROUND * round_number, RAW_TAG_BASE + TAGS_PER_ROUND * (round_number + 1)))
    command = (function.command | CMD_MEMORY | CMD_BUS_MASTER | CMD_PARITY | CMD_SERR | CMD_INT_DISABLE) & 0xFFFF
    devctl = (function.devctl & ~DEVCTL_RELAXED | DEVCTL_UR_REPORTING) & 0xFFFF
    msix = function.cfg_read(CAP_MSIX) | MSIX_FUNCTION_MASK
    config = [config_write_raw(bus, 0x04, command, next(tags)),
              config_write_raw(bus, 0x0C, 0x10, next(tags), first_be=0x1),
              config_write_raw(bus, 0x3C, 0x5A, next(tags), first_be=0x1),
              config_write_raw(bus, CAP_EXP + 0x08, devctl, next(tags)),
              config_write_raw(bus, CAP_MSIX, msix, next(tags))]
    requests = list(config)
    for offset in (0x00, 0x04, 0x08, 0x10, CAP_EXP + 0x08, CAP_MSIX):
        requests.append(config_read_raw(bus, offset, next(tags)))
    spads = {}
    for number in range(8):
        register = random.choice((SPAD, PEER_SPAD)) + 4 * random.randrange(SPAD_COUNT)
        value = random.getrandbits(32) | 1
        spads[register] = value
        requests.append(bar0_write_raw(base, register, value))
        requests.append(bar0_read_raw(base, random.choice((SPAD, PEER_SPAD)) + 4 * random.randrange(SPAD_COUNT),
                                      next(tags)))
    while len(requests) < BURST_REQUESTS:
        requests.append(window_write(DOWN))
    random.shuffle(requests)

    # Keep the configuration writes ahead of a read that would see them
    requests = config + [raw for raw in requests if raw not in config]
    return requests, spads


def queue_apb_noise(env, count):
    """Keep both APB ports busy with reads, so the register arbiter serves the receive queue more slowly."""
    for side in (env.a, env.b):
        for _ in range(count):
            side.apb.queue.append({"write": False, "addr": BRIDGE_ID, "data": 0, "strb": 0, "nocheck": True,
                                   "event": Event(), "rdata": None, "slverr": None})


class StallWatch:
    """Cycles in which a side offers a beat and the bridge holds its receive stream."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.cycles = []
        env.hooks.append(self.tick)

    def tick(self, cycle):
        if self.side.link and self.side.rx.beat is not None and not int(self.side.rx_sig["ready"].value):
            self.cycles.append(cycle)

    def stop(self):
        self.env.hooks.remove(self.tick)


async def reenumerate(env, index):
    """Link up, enumeration, Memory Space and Bus Master Enable, without touching the other registers."""
    side = (env.a, env.b)[index]
    await side.link_up()
    env.log.info("side %s: link up again at cycle %d, advertising %s", side.name, side.link_up_cycle,
                 side.init_values[:4])
    await side.rc.enumerate(timeout=20, timeout_unit="us")
    device = side.rc.find_device(DEVICE)
    env.check(device is not None, "%s: root complex did not find the function again" % side.name)
    await device.enable_device()
    await device.set_master()
    side.device = device


async def open_windows_over_apb(env, index):
    """Place both direct windows through configuration space and program them over APB, with no posted TLP."""
    await config_write(env, index, 0x18, BAR2_BASE[index] & 0xFFFFFFFF)
    await config_write(env, index, 0x1C, BAR2_BASE[index] >> 32)
    await config_write(env, index, 0x20, BAR4_BASE[index] & 0xFFFFFFFF)
    await config_write(env, index, 0x24, BAR4_BASE[index] >> 32)
    apb = (env.a, env.b)[index].apb
    base = APB_BAR0[index]
    for offset, value in ((0x10, XLAT2[index]), (0x18, XLAT4[index])):
        await apb.write(base + offset, value & 0xFFFFFFFF)
        await apb.write(base + offset + 4, value >> 32)
    for slot, rid in enumerate(ALLOWED_RIDS):
        await apb.write(base + 0x180 + 4 * slot, (1 << 31) | rid)
        await apb.write(base + 0x200 + 4 * slot, (1 << 31) | rid)
    await apb.write(base + 0x004, 0x6)
    await apb.read(base + 0x004)


async def check_reset_function(env, spads):
    """The function of the down side is back at its reset values, and the old link's writes took effect in full."""
    command = await config_read(env, DOWN, 0x04)
    env.check(not command & (CMD_PARITY | CMD_SERR | CMD_INT_DISABLE),
              "Command of function b is %#06x after the reset, an old configuration write took effect" % (
                  command & 0xFFFF))
    cache_line = await config_read(env, DOWN, 0x0C)
    env.check(cache_line & 0xFF == 0, "Cache Line Size of function b is %#x after the reset" % (cache_line & 0xFF))
    await config_read(env, DOWN, 0x3C)
    devctl = await config_read(env, DOWN, CAP_EXP + 0x08)
    env.check(devctl & DEVCTL_RELAXED and not devctl & DEVCTL_UR_REPORTING,
              "Device Control of function b is %#06x after the reset, an old configuration write took effect" % (
                  devctl & 0xFFFF))
    msix = await config_read(env, DOWN, CAP_MSIX)
    env.check(not msix & MSIX_FUNCTION_MASK, "MSI-X Function Mask of function b is set after the reset")

    # Own scratchpads are reset, the peer's keep the old link's writes
    for register in range(SPAD, SPAD + 4 * SPAD_COUNT, 4):
        value, _ = await env.b.apb.read(APB_BAR0[DOWN] + register)
        env.check(value == 0, "SPAD %#x of function b reads %#x after the reset" % (register, value))
    for register, value in spads.items():
        if register >= PEER_SPAD:
            seen, _ = await env.a.apb.read(APB_BAR0[SURVIVOR] + SPAD + register - PEER_SPAD)
            env.log.info("old link's PEER_SPAD write %#x: SPAD of function a reads %#x, last written %#x",
                         register, seen, value)


async def requests_at_down(dut, hot):
    env = Env(dut, watchdog=400000)
    await contain_setup(env)
    answers = Answers(env, env.b)
    stalls = StallWatch(env, env.b)
    reached = 0
    for round_number in range(ROUNDS):
        burst, spads = old_link_burst(env, round_number)
        old_tags = {(raw.dws[1] >> 8) & 0xFF for raw in burst if raw.fc_class() == T.NP}

        # Send the burst with the arbiter slowed by APB reads, and go down while the receive queue is full
        stalls.cycles.clear()
        queue_apb_noise(env, APB_NOISE)
        for raw in burst:
            env.b.inject(raw)
        target = random.randint(1, 6)
        await env.wait_for(lambda: len(stalls.cycles) >= target or not env.b.rx.queue, 4000,
                           "the receive queue of b to fill")
        taken = [raw for raw in burst if raw.done_cycle is not None]
        down = await take_down(env, DOWN, hot)
        if stalls.cycles:
            reached += 1
        env.log.info("round %d: %s at cycle %d after %d stall cycles, %d of %d requests taken (%d non-posted)",
                     round_number + 1, "hot reset" if hot else "link-down", down, len(stalls.cycles),
                     len(taken), len(burst), sum(raw.fc_class() == T.NP for raw in taken))

        # Come back after a short pulse or a few microseconds down
        await env.cycles(40 if hot else random.randint(3, 6) * CYCLES_PER_US)
        await reenumerate(env, DOWN)
        await check_reset_function(env, spads)
        late = [(tag, cpl.first_beat_cycle) for (rid, tag), cpls in answers.seen.items() for cpl in cpls
                if rid == 0x0000 and tag in old_tags and cpl.first_beat_cycle > down]
        env.check(not late, "completions of old-link requests left on the new link (tag, cycle): %s" % late)
        await set_device_control(env, DOWN, mps=256, mrrs=512)
        await open_windows_over_apb(env, DOWN)
        await env.quiesce()
        unsupported = await counter_raw(env, DOWN, EVT_UR)
        env.check(unsupported == env.model.counters[DOWN][EVT_UR],
                  "UR of side b is %d, expected %d: an old-link request was matched against reset BARs" % (
                      unsupported, env.model.counters[DOWN][EVT_UR]))
        await read_counters(env)
    stalls.stop()
    env.check(reached, "the receive stream of b was never held, so no request waited in the receive queue")
    await check_idle_occupancy(env)
    await finish(env)


@cocotb.test()
async def test_hot_reset_requests_queued(dut):
    """Hot reset pulse while configuration, BAR0 and window requests of the old link wait in the receive queue."""
    await requests_at_down(dut, hot=True)


@cocotb.test()
async def test_link_down_requests_queued(dut):
    """Link-down of some microseconds while requests of the old link wait in the receive queue."""
    await requests_at_down(dut, hot=False)


# Credit advertisement after a pulse that takes a write

def hold_posted(side):
    side.tx.mode[0] = "starve"
    side.tx.release(0)
    side.tx.limit[0] = side.tx.consumed[0]


def release_posted(side):
    side.tx.limit[0] = (side.tx.consumed[0] + side.tx_fc_init[0]) % 256
    side.tx.mode[0] = "free"


def clamp(value, low, high):
    return max(low, min(high, value))


@cocotb.test()
async def test_hot_reset_credit_advertisement(dut):
    """A write taken in the hot reset pulse cycle with the posted buffer nearly full: the new advertisement."""
    env = Env(dut, watchdog=400000)
    await contain_setup(env)
    in_pulse = 0
    for round_number in range(CREDIT_ROUNDS):
        # Fill b's posted buffer toward a, two writes a beat, while a withholds posted credits
        hold_posted(env.a)
        # Mix in writes of two halves, so that the pulse may also cut one off after its header
        writes = [env.b.inject(window_write(DOWN, size=random.choice(CREDIT_SIZES), aligned=True))
                  for _ in range(CREDIT_WRITES)]
        target = random.randint(CREDIT_WRITES - 14, CREDIT_WRITES - 4)
        await env.wait_for(lambda: sum(raw.done_cycle is not None for raw in writes) >= target, 2000,
                           "%d writes taken on b" % target)
        pulse = await take_down(env, DOWN, hot=True)
        await env.cycles(20)
        held = [raw for raw in writes if raw.done_cycle is not None]
        ended = [raw for raw in held if raw.done_cycle == pulse]
        cut = [raw for raw in writes if raw.done_cycle is None and raw.first_beat_cycle is not None]
        in_pulse += bool(ended)
        units = sum(raw.data_credits() for raw in held)
        seen = await occupancy(env, 1)
        env.log.info("round %d: pulse at cycle %d, %d writes held (%d units), %d ended in the pulse cycle, %d cut "
                     "off; B2A occupancy %r", round_number + 1, pulse, len(held), units, len(ended), len(cut), seen)

        # Expect clamp(free - reserve, minimum, maximum) for the new link
        await env.b.link_up()
        ph, pd = env.b.init_values[:2]
        want_ph = clamp(64 - len(held) - PH_RES, PH_MIN, PH_MAX)
        want_pd = clamp(1024 - units - PD_RES, PD_MIN, PD_MAX)
        env.log.info("round %d: advertisement %d PH %d PD, expected %d PH %d PD", round_number + 1, ph, pd,
                     want_ph, want_pd)
        env.check((ph, pd) == (want_ph, want_pd), "advertisement after the pulse is %d PH %d PD with %d writes "
                  "(%d units) held, expected %d PH %d PD" % (ph, pd, len(held), units, want_ph, want_pd))
        env.check(ph <= max(PH_MIN, 64 - seen.pbuf_headers - PH_RES) and
                  pd <= max(PD_MIN, 1024 - seen.pbuf_units - PD_RES),
                  "advertisement %d PH %d PD exceeds the free space less the reserve (%d headers, %d units in use)"
                  % (ph, pd, seen.pbuf_headers, seen.pbuf_units))

        # Offer exactly the advertised credits while the old writes still wait
        side = env.b
        await side.rc.enumerate(timeout=20, timeout_unit="us")
        device = side.rc.find_device(DEVICE)
        await device.enable_device()
        await device.set_master()
        side.device = device
        await open_windows_over_apb(env, DOWN)
        per_write = CREDIT_WRITE_BYTES // 16
        offered = [side.inject(window_write(DOWN, size=CREDIT_WRITE_BYTES, aligned=True))
                   for _ in range(min(ph, pd // per_write))]
        await env.cycles(200)
        overflow = await counter_raw(env, DOWN, EVT_RX_OVERFLOW)
        env.check(overflow == 0, "RX_OVERFLOW of side b counted %d writes within the advertised credits" % overflow)
        env.log.info("round %d: %d writes offered, %d taken before a grants posted credits", round_number + 1,
                     len(offered), sum(raw.done_cycle is not None for raw in offered))

        # Drain and expect every write and every credit back
        release_posted(env.a)
        await set_device_control(env, DOWN, mps=256, mrrs=512)
        await env.quiesce()
        env.check(env.b.outstanding_credits() == [0, 0, 0, 0], "b: credits not back at quiescence (PH, PD, NPH, "
                  "NPD) %s" % env.b.outstanding_credits())
        await read_counters(env)
    env.check(in_pulse, "no write ended in a hot reset pulse cycle, so the case was not reached")
    await check_idle_occupancy(env)
    await finish(env)
