# Markab-NTB top-level tests

import random

import cocotb
from cocotb.triggers import Event

from tb import tlp as T
from tb.bringup import (bar0, bring_up, program_ids, config_read, config_write, bar0_read, bar0_write,
                        random_write, read_counters, read_raw, finish, counter, open_windows, DEVICE,
                        ALLOWED_RIDS, BAR2_BASE, BAR4_BASE, attach_memory, open_lookup_window, lut_write,
                        random_read)
from tb.env import Env
from tb.model import (swap32, INIT_ADVERTISEMENT, EVT_UR, EVT_CA, EVT_PEER_DROP, EVT_BAR0_DROP,
                      EVT_ECC_COR, EVT_ECC_UNCOR, EVT_HDR_PARITY, CAP_EXP, CAP_AER,
                      PH_MAX, PD_MAX, PH_RES, PD_RES, PH_MIN, PD_MIN, NPH_INIT, NPD_INIT)
from tb.ecc import (find_ring_rams, find_descriptor_rams, inject_all_lines, stored_word,
                    corrupt_stored, WriteCorrupter, FieldCorrupter, RingTrace)

RAW_TAG = 0x80
INIT_VALID_CYCLES = 160
BME_TARGET_CYCLES = 256
RETURN_CYCLES = 64


def hold_posted(side):
    """Give the side's transmit stream no posted header headroom, so writes toward it wait."""
    side.tx.mode[0] = "starve"
    side.tx.release(0)
    side.tx.limit[0] = side.tx.consumed[0]


def release_posted(side):
    side.tx.limit[0] = (side.tx.consumed[0] + side.tx_fc_init[0]) % 256
    side.tx.mode[0] = "free"


def config_read_raw(function_bus, offset, tag, length=1):
    """Type 0 configuration read as raw stimulus."""
    return T.RawTlp([T.dw0(T.FMT_3DW, T.TYPE_CFG0, length), (0x0000 << 16) | (tag << 8) | 0x0F,
                     (function_bus << 24) | (offset & 0xFFC)])


async def wait_ends(env, tlps, max_cycles=4000):
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in tlps), max_cycles,
                       "the ends of %d TLPs" % len(tlps))


@cocotb.test()
async def test_init_advertisement(dut):
    """Initial credit advertisement and reserve after reset, and no returns while idle."""
    env = Env(dut, watchdog=5000)
    await env.start()
    waited = env.cycle - env.release_cycle
    await env.wait_for(lambda: env.a.init_valid and env.b.init_valid, INIT_VALID_CYCLES - waited,
                       "m_rxfc_init_valid within %d cycles of reset" % INIT_VALID_CYCLES)
    env.log.info("m_rxfc_init_valid high on both sides %d cycles after reset", env.cycle - env.release_cycle)
    for side in (env.a, env.b):
        env.log.info("side %s advertises %s", side.name, side.last_init)
        env.check(side.last_init == INIT_ADVERTISEMENT, "%s: advertisement %s, expected %s" % (
            side.name, side.last_init, INIT_ADVERTISEMENT))
    held = list(env.a.last_init)
    await env.cycles(20)
    env.check(env.a.last_init == held, "advertisement changed while the link was down")
    await env.link_up()
    await env.cycles(100)
    for side in (env.a, env.b):
        env.check(side.returned == [0, 0, 0, 0], "%s: credits returned while idle %s" % (side.name, side.returned))
    env.finish()


@cocotb.test()
async def test_enumeration(dut):
    """Both root complexes enumerate both functions; config space, BAR sizing and capabilities."""
    env = Env(dut, watchdog=120000)
    await bring_up(env, windows=False)
    for index in range(2):
        env.log.info("side %s: reading the configuration space", "ab"[index])
        for offset in list(range(0x00, 0x40, 4)) + list(range(0x40, 0xA0, 4)) + list(range(0x100, 0x130, 4)):
            await config_read(env, index, offset)

        env.log.info("side %s: BAR sizing", "ab"[index])
        for offset in (0x10, 0x14, 0x18, 0x1C, 0x20, 0x24):
            saved = await config_read(env, index, offset)
            await config_write(env, index, offset, 0xFFFFFFFF)
            await config_read(env, index, offset)
            await config_write(env, index, offset, saved)
            await config_read(env, index, offset)

        env.log.info("side %s: capability walk", "ab"[index])
        device = (env.a, env.b)[index].device
        found = [cap for cap, _ in device.capabilities]
        env.check(found == [0x01, 0x11, 0x10], "side %s capabilities %s" % ("ab"[index], found))
        extended = [cap for cap, _ in device.ext_capabilities]
        env.check(extended[:1] == [0x0001], "side %s extended capabilities %s" % ("ab"[index], extended))

        env.log.info("side %s: writable fields", "ab"[index])
        await config_write(env, index, 0x0C, 0x12345610)
        await config_write(env, index, 0x3C, 0xFFFFFF0B)
        await config_write(env, index, CAP_EXP + 0x08, 0x0000_5F3F)
        await config_write(env, index, CAP_EXP + 0x28, 0x0000_1300)
        await config_write(env, index, 0x44, 0x0000_0001)
        for offset in (0x0C, 0x3C, CAP_EXP + 0x08, CAP_EXP + 0x28, 0x44):
            await config_read(env, index, offset)
        await config_write(env, index, CAP_EXP + 0x08, 0x0000_2810 if index == 1 else 0x0000_2850)
    await finish(env)


@cocotb.test()
async def test_register_programming(dut):
    """Windows, translation, allow lists, lookup table and scratchpads through BAR0 and APB."""
    env = Env(dut, watchdog=150000)
    await bring_up(env)
    for index in range(2):
        name = "ab"[index]
        env.log.info("side %s: BAR0 writes and read-back", name)
        apb = (env.a.apb, env.b.apb)[index]
        apb_base = 0x4000 if index == 0 else 0x8000
        await bar0_write(env, index, 0x004, 0x7)
        await bar0_read(env, index, 0x004)
        await bar0_write(env, index, 0x010, 0x1234_5000)
        await bar0_read(env, index, 0x010)
        await bar0_write(env, index, 0x014, 0x0000_00AB)
        await bar0_read(env, index, 0x014)
        for slot in (0, 7, 31):
            await bar0_write(env, index, 0x100 + 4 * slot, 0xFFFF_FFFF)
            await bar0_read(env, index, 0x100 + 4 * slot)
        for entry in (0, 1, 200, 255):
            await bar0_write(env, index, 0x800 + 8 * entry, 0xABCD_E001 + entry * 0x1000)
            await bar0_write(env, index, 0x804 + 8 * entry, entry)
            await bar0_read(env, index, 0x800 + 8 * entry)
            await bar0_read(env, index, 0x804 + 8 * entry)
        await bar0_read(env, index, 0x000)

        env.log.info("side %s: APB view of BAR0", name)
        for offset in (0x004, 0x010, 0x014, 0x100, 0x11C, 0x17C, 0x800, 0x804, 0xFF8, 0xFFC):
            await apb.read(apb_base + offset)
        await apb.write(apb_base + 0x018, 0x8765_4000)
        await apb.write(apb_base + 0x01C, 0x0000_0012)
        await bar0_read(env, index, 0x018)
        await bar0_read(env, index, 0x01C)
        await apb.write(apb_base + 0x204, 0x8000_0208)
        await bar0_read(env, index, 0x204)

    env.log.info("bridge-wide APB registers")
    await env.a.apb.read(0x0000)
    for value in (5, 10, 64000, 70000, 1234):
        await env.a.apb.write(0x100, value)
        await env.b.apb.read(0x100)
    await env.b.apb.write(0x104, 0xDEAD)
    await env.a.apb.read(0x104)
    await env.a.apb.write(0x108, 0x3)
    await env.b.apb.read(0x108)
    await env.a.apb.write(0x108, 0x0)
    for index in range(2):
        for offset in (0x10, 0x14, 0x18, 0x1C, 0x20, 0x24, 0x28):
            await env.b.apb.read(offset + 0x40 * index)
    env.log.info("unmapped APB addresses")
    for address in (0x0004, 0x00F0, 0x0110, 0x0400, 0x3FFC, 0xC000, 0xFFFC):
        await env.a.apb.read(address)
        await env.b.apb.write(address, 0xFFFF_FFFF)
    await finish(env)


@cocotb.test()
async def test_tables_while_down(dut):
    """Allow lists and lookup table written over APB while both links are down survive link up."""
    env = Env(dut, watchdog=100000)
    env.a.attach_rc(2)
    env.b.attach_rc(0)
    await env.start()
    await program_ids(env)
    entries = []
    for index, base in ((0, 0x4000), (1, 0x8000)):
        for offset in (0x100, 0x1FC, 0x200, 0x800, 0x804, 0xFF8, 0xFFC):
            value = random.getrandbits(32)
            await (env.a.apb, env.b.apb)[index].write(base + offset, value)
            entries.append((index, base, offset))
    for index, base, offset in entries:
        await env.a.apb.read(base + offset)
        await env.b.apb.read(base + offset)
    await env.link_up()
    for side in (env.a, env.b):
        await side.rc.enumerate(timeout=20, timeout_unit="us")
        device = side.rc.find_device(DEVICE)
        await device.enable_device()
    for index, base, offset in entries:
        await bar0_read(env, index, offset)
    await finish(env)


@cocotb.test()
async def test_scratchpads(dut):
    """Own and peer scratchpads through BAR0 and APB."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, windows=False)
    for index in range(2):
        for slot in range(16):
            await bar0_write(env, index, 0x500 + 4 * slot, random.getrandbits(32))
        for slot in (0, 15):
            await bar0_read(env, index, 0x500 + 4 * slot)
            await (env.a.apb, env.b.apb)[index].read((0x4000, 0x8000)[index] + 0x500 + 4 * slot)
    for slot in (0, 15):
        await bar0_read(env, 0, 0x540 + 4 * slot)
        await bar0_write(env, 0, 0x540 + 4 * slot, 0xA5A5_0000 + slot)
        await bar0_read(env, 0, 0x540 + 4 * slot)
        await bar0_read(env, 1, 0x500 + 4 * slot)
        await bar0_read(env, 1, 0x540 + 4 * slot)

    # Write through APB, with partial strobes, and read back through the peer's view
    for index in range(2):
        apb_base = (0x4000, 0x8000)[index]
        for slot in (3, 8):
            await env.a.apb.write(apb_base + 0x500 + 4 * slot, random.getrandbits(32))
            await env.b.apb.write(apb_base + 0x500 + 4 * slot, random.getrandbits(32), strb=0x6)
            await bar0_read(env, 1 - index, 0x540 + 4 * slot)
            await env.a.apb.read((0x8000, 0x4000)[index] + 0x540 + 4 * slot)
        await env.b.apb.write(apb_base + 0x540 + 4 * 7, 0x5A5A_0000 | index)
        await bar0_read(env, 1 - index, 0x500 + 4 * 7)

    # Both hosts write SPAD[5] of function B at once, each through its own view
    env.log.info("both hosts write one scratchpad")
    last = {}
    for offset in range(-6, 7, 2):
        values = {"a": 0xAA00_0000 | (offset & 0xFF), "b": 0xBB00_0000 | (offset & 0xFF)}
        writes = {"a": host_write_at(env, 0, 0x540 + 4 * 5, values["a"]),
                  "b": host_write_at(env, 1, 0x500 + 4 * 5, values["b"])}
        first, second = ("a", "b") if offset >= 0 else ("b", "a")
        env.sides[first].inject(writes[first])
        await env.cycles(abs(offset))
        env.sides[second].inject(writes[second])
        await env.quiesce()
        seen, _ = await read_raw(env, 0x8000 + 0x500 + 4 * 5)
        env.check(seen in values.values(), "offset %d: SPAD[5] holds 0x%08x, expected 0x%08x or 0x%08x" % (
            offset, seen, values["a"], values["b"]))
        env.model.function[1].spad[5] = seen
        winner = "a" if seen == values["a"] else "b"
        last[winner] = last.get(winner, 0) + 1
        env.cover["scratchpad race, host %s last" % winner] += 1
        await bar0_read(env, 0, 0x540 + 4 * 5)
        await bar0_read(env, 1, 0x500 + 4 * 5)
    env.log.info("last writer per round: %s", last)
    await finish(env)


def host_write_at(env, index, offset, value):
    """BAR0 write of one DW from host index as raw stimulus."""
    return T.mem_write(bar0(env, index) + offset, value.to_bytes(4, "little"), rid=0x0000)


async def posted_traffic(env, count, max_bytes, ready_prob=1.0, rx_idle=0.0, lookup=False):
    env.a.tx.ready_prob = ready_prob
    env.b.tx.ready_prob = ready_prob
    env.a.rx.idle_prob = rx_idle
    env.b.rx.idle_prob = rx_idle
    for number in range(count):
        for index, side in enumerate((env.a, env.b)):
            if lookup and random.random() < 0.4:
                side.inject(lut_write(env, index, max_bytes=max_bytes[index]))
            else:
                side.inject(random_write(index, max_bytes=max_bytes[index]))
    await env.quiesce(max_cycles=40 * count + 2000)
    env.log.info("forwarded %d pieces toward a and %d toward b", env.scoreboard.matched[0], env.scoreboard.matched[1])


async def lookup_reads(env, count, max_bytes):
    """Reads through the lookup-table window mixed with writes through every window, both ways."""
    tags = {}
    for number in range(count):
        for index, side in enumerate((env.a, env.b)):
            rid = random.choice(ALLOWED_RIDS)
            tag = tags.get((index, rid), RAW_TAG)
            tags[(index, rid)] = tag + 1
            side.inject(random_read(env, index, rid, tag, window=1, max_bytes=1024))
            side.inject(lut_write(env, index, max_bytes=max_bytes[index]) if number % 2
                        else random_write(index, max_bytes=max_bytes[index]))
    await env.quiesce(max_cycles=60 * count + 4000)
    env.log.info("%d reads forwarded", env.cover["outcome read"])


@cocotb.test()
async def test_posted_random(dut):
    """Writes both ways at once through all three windows, random sizes and alignment, A MPS 512, B MPS 128."""
    env = Env(dut, watchdog=300000)
    attach_memory(env)
    await bring_up(env, mps=(2, 0))
    for index in range(2):
        await open_lookup_window(env, index)
    env.log.info("phase 1: free flow")
    await posted_traffic(env, 150, (512, 128), lookup=True)
    env.log.info("phase 2: transmit backpressure and ingress gaps")
    await posted_traffic(env, 150, (512, 128), ready_prob=0.5, rx_idle=0.3, lookup=True)
    env.log.info("phase 3: reads through the lookup-table window among writes")
    for side in (env.a, env.b):
        side.tx.ready_prob = 1.0
        side.rx.idle_prob = 0.0
    await lookup_reads(env, 40, (512, 128))
    await finish(env)


@cocotb.test()
async def test_posted_via_root_complex(dut):
    """Writes sent by the root complex models, metered by their own flow control."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 0))
    for number in range(60):
        await env.a.send_via_rc(random_write(0, max_bytes=512))
        await env.b.send_via_rc(random_write(1, max_bytes=128))
    await finish(env)


@cocotb.test()
async def test_posted_outcomes(dut):
    """Allow-list miss, window miss, disabled window, MSE clear and peer BME clear."""
    env = Env(dut, watchdog=150000)
    await bring_up(env)
    model = env.model

    async def expect_drop(description, raw, event, index=0):
        before = counter(env, index, event)
        (env.a, env.b)[index].inject(raw)
        await env.quiesce()
        env.check(counter(env, index, event) == before + 1, "%s: model did not count it" % description)
        await read_counters(env)
        env.log.info("%s: counted", description)

    env.log.info("allow-list hit and miss")
    await expect_drop("allow-list miss", random_write(0, rids=(0x0A0B,)), EVT_CA)
    env.a.inject(random_write(0, rids=(ALLOWED_RIDS[1],)))
    await env.quiesce()

    env.log.info("window miss")
    await expect_drop("window miss", T.mem_write(0x7000_0000, b"\x11" * 32, rid=0x0100), EVT_UR)

    env.log.info("disabled window")
    await bar0_write(env, 0, 0x004, 0x2)
    await bar0_read(env, 0, 0x004)
    await expect_drop("disabled BAR4 window", random_write(0, window=4), EVT_UR)
    await bar0_write(env, 0, 0x004, 0x6)
    await bar0_read(env, 0, 0x004)

    env.log.info("lookup-table window with an invalid entry")
    await bar0_write(env, 0, 0x004, 0x7)
    await bar0_read(env, 0, 0x004)
    bar1 = model.function[0].bar_base(1)
    await expect_drop("invalid lookup-table entry", T.mem_write(bar1 + 0x40, b"\x22" * 16, rid=0x0100), EVT_UR)

    env.log.info("Memory Space Enable clear")
    command = await config_read(env, 0, 0x04)
    await config_write(env, 0, 0x04, command & ~0x2)
    await expect_drop("MSE clear", random_write(0), EVT_UR)
    await config_write(env, 0, 0x04, command)

    env.log.info("peer Bus Master Enable clear")
    command = await config_read(env, 1, 0x04)
    await config_write(env, 1, 0x04, command & ~0x4)
    await bar0_read(env, 0, 0x000)
    await expect_drop("peer BME clear", random_write(0), EVT_PEER_DROP)
    await config_write(env, 1, 0x04, command)
    await bar0_read(env, 0, 0x000)
    env.a.inject(random_write(0))
    await env.quiesce()

    env.log.info("BAR0 access of a wrong size and a read through a window")
    bar0 = model.function[0].bar_base(0)
    await expect_drop("BAR0 write of 3 DW", T.mem_write(bar0 + 0x500, b"\x33" * 12, rid=0x0100), EVT_BAR0_DROP)
    env.a.inject(T.mem_read(bar0 + 0x504, 8, rid=0x0100, tag=RAW_TAG))
    env.a.inject(T.mem_read(bar0 + 0x010, 8, rid=0x0208, tag=RAW_TAG + 4))
    env.a.inject(T.mem_read(BAR2_BASE[0] + 0x1000, 64, rid=0x0100, tag=RAW_TAG + 1))
    env.a.inject(T.mem_read(BAR4_BASE[0] + 0x2004, 6, rid=0x0208, tag=RAW_TAG + 2))
    env.a.inject(T.mem_read(0x7100_0000, 8, rid=0x0100, tag=RAW_TAG + 3))
    await finish(env)


@cocotb.test()
async def test_good_then_unsupported(dut):
    """One beat carries a good posted write in half 0 and an unsupported posted request in half 1."""
    env = Env(dut, watchdog=100000)
    await bring_up(env)
    env.a.rx.hold_cycles = 4
    good = random_write(0, window=2, size=32)
    bad = T.mem_write(BAR2_BASE[0] + 0x800, b"\x44" * 16, rid=0x0100)
    bad.dws[0] |= 1 << 10
    env.a.inject(good)
    env.a.inject(bad)
    await env.quiesce()
    env.check(good.first_beat_cycle == bad.first_beat_cycle, "the two TLPs were not packed into one beat")
    env.log.info("both TLPs in the beat of cycle %d", good.first_beat_cycle)
    await finish(env)


@cocotb.test()
async def test_messages(dut):
    """PME_Turn_Off, Set_Slot_Power_Limit and vendor-defined messages."""
    env = Env(dut, watchdog=100000)
    await bring_up(env)
    for index, side in enumerate((env.a, env.b)):
        side.inject(T.message(T.MSG_PME_TURN_OFF, 0x0000, 0x3))
        side.inject(T.message(T.MSG_SET_SLOT_PWR, 0x0000, 0x4, data=[swap32((0x1 << 8) | 0x55 + index)]))
        side.inject(T.message(T.MSG_VENDOR1, 0x0000, 0x4))
        side.inject(T.message(T.MSG_VENDOR0, 0x0000, 0x4))
        await env.quiesce()
        await config_read(env, index, CAP_EXP + 0x04)
    await finish(env)


@cocotb.test()
async def test_ingress_nullify(dut):
    """Nullified writes: one that cuts through and one that splits."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 0))

    env.log.info("cut-through write nullified after its header left")
    cut = T.mem_write(BAR2_BASE[0] + 0x3000, bytes(range(128)), rid=0x0100)
    cut.tail_delay = 40
    cut.nullify = True
    env.a.inject(cut)
    await env.quiesce()
    env.log.info("egress nullified %d cut-through write(s)", env.scoreboard.nullified[1])

    env.log.info("split write nullified")
    split = T.mem_write(BAR2_BASE[0] + 0x5000, bytes(range(256)) * 2, rid=0x0100)
    split.tail_delay = 40
    split.nullify = True
    env.a.inject(split)
    await env.quiesce()

    env.log.info("good traffic afterwards")
    for number in range(20):
        env.a.inject(random_write(0, max_bytes=512))
    await finish(env)


@cocotb.test()
async def test_malformed(dut):
    """Malformed posted and non-posted TLPs are dropped and logged, and their credits return at once."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 0))

    # Build posted ones
    too_long = T.mem_write(BAR2_BASE[1] + 0x100, b"\x55" * 256, rid=0x0100)
    crossing = T.mem_write(BAR2_BASE[0] + 0xFC0, b"\x66" * 128, rid=0x0100)
    bad_be = T.mem_write(BAR2_BASE[0] + 0x200, b"\x77" * 64, rid=0x0100)
    bad_be.dws[1] &= ~0xF0
    short = T.mem_write(BAR2_BASE[0] + 0x400, b"\x88" * 64, rid=0x0100)
    short.dws = short.dws[:-2]

    # Build non-posted ones
    cfg_long = config_read_raw(1, 0x04, RAW_TAG, length=2)
    read_be = T.mem_read(BAR2_BASE[0] + 0x100, 4, rid=0x0100, tag=RAW_TAG + 1)
    read_be.dws[1] |= 0xF0
    read_long = T.mem_read(BAR4_BASE[1] + 0x100, 8, rid=0x0208, tag=RAW_TAG + 2)
    read_long.dws += [0x1234_5678, 0x9ABC_DEF0]

    env.log.info("sending four malformed writes and three malformed reads")
    bad = [too_long, read_long]
    env.b.inject(too_long)
    env.b.inject(read_long)
    for raw in (crossing, cfg_long, bad_be, read_be, short):
        env.a.inject(raw)
        bad.append(raw)
    await wait_ends(env, bad)
    last_end = max(raw.done_cycle for raw in bad)
    await env.wait_for(lambda: env.a.outstanding_credits() == [0, 0, 0, 0]
                       and env.b.outstanding_credits() == [0, 0, 0, 0], RETURN_CYCLES,
                       "credits of the malformed TLPs within %d cycles" % RETURN_CYCLES)
    env.log.info("all credits back %d cycles after the last malformed end", env.cycle - last_end)
    await env.quiesce()
    await read_counters(env)

    env.log.info("good writes afterwards")
    env.a.inject(random_write(0, size=64))
    env.b.inject(random_write(1, size=64))
    await finish(env)


@cocotb.test()
async def test_error_log(dut):
    """Which events reach the first and last error logs, and clearing them."""
    env = Env(dut, watchdog=150000)
    await bring_up(env)
    bar0 = env.model.function[0].bar_base(0)

    async def step(description, raw):
        env.log.info("%s", description)
        env.a.inject(raw)
        await env.quiesce()
        await read_counters(env)

    # Raise events that are only counted
    await step("Vendor_Defined Type 1 message", T.message(T.MSG_VENDOR1, 0x0000, 0x4))
    nullified = random_write(0, size=64)
    nullified.nullify = True
    await step("nullified write", nullified)
    await step("poisoned write to a window", T.mem_write(BAR2_BASE[0] + 0x600, b"\x5A" * 32, rid=0x0100, ep=1))

    # Raise logged events
    await step("malformed write", T.mem_write(BAR2_BASE[0] + 0xFF0, b"\x66" * 64, rid=0x0100))
    await step("window miss (UR)", T.mem_write(0x7000_0000, b"\x11" * 16, rid=0x0100))
    await step("allow-list miss (CA)", random_write(0, rids=(0x0A0B,)))
    await step("BAR0 write of 3 DW (BAR0_DROP)", T.mem_write(bar0 + 0x500, b"\x33" * 12, rid=0x0100))
    command = await config_read(env, 1, 0x04)
    await config_write(env, 1, 0x04, command & ~0x4)
    await step("peer Bus Master Enable clear (PEER_DROP)", random_write(0))
    await config_write(env, 1, 0x04, command)

    # Clear and log again
    env.log.info("clearing the logs of side a")
    await env.b.apb.write(0x0200, 0x8000_0000)
    await read_counters(env)
    await step("Vendor_Defined Type 0 message (UR)", T.message(T.MSG_VENDOR0, 0x0000, 0x4))
    await finish(env)


@cocotb.test()
async def test_ecc_errors(dut):
    """Single-bit errors corrected, double-bit errors before the header left poison the write."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 2))
    rams = find_ring_rams(env)

    env.log.info("single-bit errors are corrected and counted")
    hold_posted(env.b)
    write = T.mem_write(BAR2_BASE[0] + 0x1000, bytes(range(256)), rid=0x0100)
    env.a.inject(write)
    await wait_ends(env, [write], 200)
    await env.cycles(20)
    await inject_all_lines(env, rams["a2b"], bits=1)
    release_posted(env.b)
    await env.quiesce()
    value, _ = await read_raw(env, 0x0280 + 4 * EVT_ECC_COR)
    env.check(value >= 1, "ECC_COR did not count the corrected errors (%d)" % value)
    for number in range(value):
        env.model.event(0, EVT_ECC_COR)

    env.log.info("double-bit error before the header left poisons the write")
    hold_posted(env.b)
    write = T.mem_write(BAR2_BASE[0] + 0x2000, bytes(range(256)), rid=0x0100)
    env.a.inject(write)
    await wait_ends(env, [write], 200)
    await env.cycles(20)
    # Every line is corrupted, so a line read after the header left may also nullify the write
    env.scoreboard.posted[1][0].expect_poison = True
    env.scoreboard.posted[1][0].allow_nullify = True
    await inject_all_lines(env, rams["a2b"], bits=2)
    release_posted(env.b)
    await env.quiesce()
    value, _ = await read_raw(env, 0x0280 + 4 * EVT_ECC_UNCOR)
    env.check(value >= 1, "ECC_UNCOR did not count the uncorrectable error (%d)" % value)
    for number in range(value):
        env.model.event(0, EVT_ECC_UNCOR)
    await finish(env)


@cocotb.test()
async def test_ecc_late_error(dut):
    """Double-bit error in the last ring line of a stored write, found after its header left."""
    env = Env(dut, watchdog=100000)
    env.b.tx_fc_init = [1, 32, 32, 256, 0, 0]
    await bring_up(env, mps=(2, 2))
    ram = find_ring_rams(env)["a2b"]
    trace = RingTrace(env, ram)

    # Store a 512-byte write toward b while b grants no posted header credit
    board = env.scoreboard
    delivered = board.matched[1]
    hold_posted(env.b)
    payload = b"".join(bytes([0xC0 | (number >> 8), number & 0xFF, 0x5A, 0xA5]) for number in range(128))
    write = T.mem_write(BAR2_BASE[0] + 0x2000, payload, rid=0x0100)
    env.a.inject(write)
    await wait_ends(env, [write], 200)
    await env.cycles(40)
    env.check(len(board.posted[1]) == 1 and board.matched[1] == delivered and env.b.tx.current is None,
              "the write did not wait in the ring (%d predicted, %d seen)" % (len(board.posted[1]),
                                                                              board.matched[1] - delivered))

    # Find the latest payload DW stored in the ring
    # The tail that does not fill a line is not written to the RAM while the write waits, so the target is the
    # latest DW that is.
    width = len(ram.inj_mask)
    env.check(len(ram.wdata) == width, "ring write data has %d bits and the injection mask %d" % (
        len(ram.wdata), width))
    hdr = write.hdr_dw
    index_of = {value: number for number, value in enumerate(write.dws[hdr:])}
    best = None
    for cycle, address, data in trace.writes:
        if cycle < write.first_beat_cycle:
            continue
        for position in range(width - 31):
            number = index_of.get((data >> position) & 0xFFFFFFFF)
            if number is not None and (best is None or number > best[0]):
                best = (number, cycle, address, data, position)
    env.check(best is not None, "no payload DW of the write was found in the ring writes")
    number, written, address, data, position = best
    env.check(number >= len(index_of) // 2, "the latest stored payload DW is %d of %d" % (number, len(index_of)))
    env.check(stored_word(ram, address) in (None, data), "ring line %d does not hold what was written" % address)
    env.log.info("payload DW %d of %d is the latest in the ring, line %d at bit %d, written in cycle %d", number,
                 len(index_of), address, position, written)

    # Flip two bits of that DW in the stored line
    mask = (1 << (position + 3)) | (1 << (position + 21))
    route = await corrupt_stored(env, ram, address, mask)
    env.check(stored_word(ram, address) in (None, data ^ mask), "ring line %d was not corrupted" % address)
    env.log.info("flipped bits %d and %d of ring line %d through %s", position + 3, position + 21, address,
                 route)
    board.posted[1][0].expect_nullify = True
    env.model.event(0, EVT_ECC_UNCOR)

    # Grant one header credit and wait for the egress end
    inject_cycle = env.cycle
    release_posted(env.b)
    await env.wait_for(lambda: board.nullified[1] + board.matched[1] > delivered, 400, "the write on side b")
    header_cycle = board.last_nullified.first_beat_cycle if board.last_nullified is not None else None
    reads = trace.reads_of(address, inject_cycle)
    env.log.info("egress header in cycle %s, corrupted line read in cycles %s, ring reads %s", header_cycle, reads,
                 [entry for entry in trace.reads if entry[0] > inject_cycle][:8])
    if header_cycle is not None and reads and reads[0] < header_cycle:
        env.cover["ring line read before a nullified header left"] += 1
    env.check(board.nullified[1] == 1, "side b saw %d nullified writes, expected 1" % board.nullified[1])
    env.check(reads, "the corrupted ring line %d was never read" % address)
    trace.close()
    await env.quiesce()
    await read_counters(env)

    # Check that posted traffic still flows with one PH of headroom
    env.log.info("good traffic afterwards with a PH limit of 1")
    for number in range(12):
        env.a.inject(random_write(0, max_bytes=512))
    await env.quiesce(max_cycles=4000)
    env.check(board.matched[1] - delivered >= 12, "only %d writes reached side b after the nullified one" % (
        board.matched[1] - delivered))
    await finish(env)


@cocotb.test()
async def test_ecc_cut_through_error(dut):
    """Double-bit error written into a ring line of a slow cut-through write before its header left."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 2))
    rams = find_ring_rams(env)
    corrupter = WriteCorrupter(env, rams["b2a"], bits=2)

    # Send a 512-byte write toward a whose last beat comes 60 cycles late
    write = T.mem_write(BAR2_BASE[1] + 0x2000, bytes(range(256)) * 2, rid=0x0100)
    write.tail_delay = 60

    # Corrupt its second ring line as it is written
    task = cocotb.start_soon(corrupter.run(lambda: write.done_cycle is not None and env.cycle > write.done_cycle + 8,
                                           skip=1))
    env.b.inject(write)
    await env.wait_for(lambda: env.a.tx.current is not None, 200, "the egress header on side a")
    header_cycle = env.a.tx.current.first_beat_cycle

    def first_read():
        if not corrupter.writes:
            return None
        written = corrupter.writes[0][0]
        reads = [cycle for cycle, address in corrupter.reads if address == corrupter.target and cycle > written]
        return reads[0] if reads else None
    await env.wait_for(lambda: first_read() is not None or write.done_cycle is not None, 200,
                       "a read of the corrupted line")
    read_cycle = first_read()
    env.check(write.done_cycle is None, "the ingress end arrived before the case was decided")

    # Expect nullify if the line was read from the ring after the header left, else poison
    late = read_cycle is not None and read_cycle > header_cycle
    write.expect_nullify = late
    write.expect_poison = not late
    env.log.info("ring line %s written in cycle %s, read from the ring in cycle %s, egress header in cycle %d: "
                 "expecting %s", corrupter.target, corrupter.writes[0][0] if corrupter.writes else None, read_cycle,
                 header_cycle, "nullify" if late else "poison")
    line = await task
    env.log.info("ring writes %s, reads %s, ingress end in cycle %s", corrupter.written[-6:], corrupter.reads[-6:],
                 write.done_cycle)
    env.check(line is not None, "no second ring line was written")
    corrupter.close()
    await env.quiesce()

    # Check the counts on side b
    env.check(env.scoreboard.nullified[0] == int(late), "side a saw %d nullified writes" % env.scoreboard.nullified[0])
    env.model.event(1, EVT_ECC_UNCOR)
    await read_counters(env)

    env.log.info("good traffic afterwards")
    for number in range(10):
        env.b.inject(random_write(1, max_bytes=512))
    await finish(env)


@cocotb.test()
async def test_header_parity(dut):
    """A stored header with a flipped bit is discarded and counted, never forwarded (review finding R17)."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 2))
    rams = find_descriptor_rams(env)
    env.check(rams["a2b"] is not None, "no descriptor RAM model with an injection port, so the case cannot be reached")

    # Fill the posted queue toward b, so later descriptors wait in the RAM
    hold_posted(env.b)
    fillers = [env.a.inject(random_write(0, max_bytes=256)) for _ in range(12)]
    await wait_ends(env, fillers)
    await env.cycles(40)

    # Flip a header bit of two writes as their descriptors are written
    corrupters = []
    for number, bit in enumerate((20, 8)):
        write = T.mem_write(BAR2_BASE[0] + 0x4000 + 0x100 * number, bytes(range(64)), rid=0x0100)
        corrupter = FieldCorrupter(env, rams["a2b"], write.dws[0], bit)
        task = cocotb.start_soon(corrupter.run(400))
        env.a.inject(write)
        await wait_ends(env, [write], 400)
        env.check(await task is not None, "the header DW0 of %r was never written to the descriptor RAM" % write)
        corrupters.append(corrupter)

        # Replace the predicted forward by a discard counted on side a.
        # The log is left unchecked, because the header kept there may be the stored one.
        board = env.scoreboard
        board.posted[1] = [piece for piece in board.posted[1] if piece.source is not write]
        env.model.event(0, EVT_HDR_PARITY)
        env.model.log_open[0] = True
        env.log.info("header DW0 bit %d flipped in stored descriptor %d: expecting a discard", bit,
                     corrupter.done[1])

    # Release the credits and check that each corrupted descriptor was read from the RAM
    release_posted(env.b)
    await env.quiesce()
    for corrupter in corrupters:
        cycle, address, position = corrupter.done
        reads = [read for read, slot in corrupter.reads if slot == address and read > cycle]
        env.check(reads, "descriptor %d was only read in the cycle it was written, so the case was missed" % address)
        corrupter.close()
    await read_counters(env)

    env.log.info("good traffic afterwards")
    for number in range(20):
        env.a.inject(random_write(0, max_bytes=512))
    await finish(env)


@cocotb.test()
async def test_nullify_credit_leak(dut):
    """Many nullified cut-through writes toward a side with a posted header limit of 4."""
    env = Env(dut, watchdog=150000)
    env.b.tx_fc_init = [4, 1024, 32, 256, 0, 0]
    await bring_up(env, mps=(2, 2))
    count = 24

    env.log.info("sending %d cut-through writes, each nullified after its header left", count)
    writes = []
    for number in range(count):
        write = T.mem_write(BAR2_BASE[0] + 0x1000 * number + 0x80, bytes([number]) * 128, rid=0x0100)
        write.tail_delay = 40
        write.nullify = True
        env.a.inject(write)
        writes.append(write)
    await wait_ends(env, writes, 20 * count * 10)
    await env.quiesce()
    seen = env.scoreboard.nullified[1]
    env.log.info("side b saw %d nullified writes against a PH limit of 4", seen)
    env.check(seen > 4, "only %d writes were nullified on egress, so the credit case was not reached" % seen)

    env.log.info("posted traffic toward b must still flow")
    for number in range(40):
        env.a.inject(random_write(0, max_bytes=512))
    await env.quiesce(max_cycles=8000)
    await finish(env)


@cocotb.test()
async def test_credit_starvation(dut):
    """Transmit backpressure and starvation of each credit type; writes pass waiting completions."""
    env = Env(dut, watchdog=150000)
    env.b.tx_fc_init = [16, 256, 32, 256, 0, 0]
    env.a.tx_fc_init = [64, 1024, 32, 256, 8, 0]
    env.a.tx_fc_inf = (False, False, False, False, False, True)
    await bring_up(env)
    for index, name in ((0, "PH"), (1, "PD")):
        env.log.info("starving %s on side b", name)
        env.b.tx.mode[index] = "starve"
        for number in range(40):
            env.a.inject(random_write(0, max_bytes=512))
        await env.cycles(1500)
        env.log.info("releasing %s after %d forwarded pieces", name, env.scoreboard.matched[1])
        held = len(env.scoreboard.posted[1])
        env.check(held > 0, "no write waited while %s was starved" % name)
        env.b.tx.mode[index] = "free"
        env.b.tx.release(index)
        await env.quiesce(max_cycles=8000)

    env.log.info("starving CPLH on side a while writes flow toward a")
    env.a.tx.mode[4] = "starve"
    bar0 = env.model.function[0].bar_base(0)
    for number in range(12):
        env.a.inject(T.mem_read(bar0 + 0x500 + 4 * (number % 16), 4, rid=0x0100, tag=RAW_TAG + number))
    for number in range(30):
        env.b.inject(random_write(1, max_bytes=128))
    await env.wait_for(lambda: len(env.scoreboard.posted[0]) == 0 and env.b.rx.idle(), 6000,
                       "writes toward a to pass the waiting completions")
    await env.cycles(200)
    waiting = sum(1 for item in env.scoreboard.local[0] if item.type == T.TYPE_CPL)
    env.check(waiting == 4, "%d of 12 completions waiting while CPLH allowed 8, expected 4" % waiting)
    env.a.tx.mode[4] = "free"
    env.a.tx.release(4)
    await finish(env)


def clamp(value, low, high):
    return max(low, min(value, high))


async def containment(env, down, hot):
    """Take one side down under posted traffic both ways, bring it back and check what survives."""
    up = 1 - down
    sides = (env.a, env.b)
    dside, uside = sides[down], sides[up]
    dname, uname = dside.name, uside.name
    apb_base = (0x4000, 0x8000)[down]
    hold_posted_up = not hot

    env.log.info("malformed write from side %s sets a sticky AER bit", dname)
    dside.inject(T.mem_write(BAR2_BASE[down] + 0xFC0, b"\x66" * 128, rid=0x0100))
    await env.quiesce()
    await config_read(env, down, CAP_AER + 0x04)

    # Queue writes both ways
    env.log.info("queueing posted writes both ways")
    hold_posted(dside)
    if hold_posted_up:
        hold_posted(uside)
    toward = [uside.inject(random_write(up, max_bytes=256)) for _ in range(10)]
    away = [dside.inject(random_write(down, max_bytes=256)) for _ in range(12)]
    await wait_ends(env, toward + away)
    await env.cycles(60)
    env.check(len(env.scoreboard.posted[down]) > 0, "no write waited toward side %s" % dname)

    # Leave a write half received
    partial = T.mem_write(BAR2_BASE[down] + 0x3000, bytes(range(256)) * 2, rid=0x0100)
    dside.rx.beat_gap = 40
    dside.inject(partial)
    await env.wait_for(lambda: getattr(partial, "header_accepted", False), 400, "the partial write's header")
    await env.cycles(50)
    env.check(partial.done_cycle is None, "the partial write ended before the link went down")
    dside.rx.beat_gap = 0

    # Take the side down
    sources = []
    for piece in env.scoreboard.posted[up]:
        if piece.source not in sources:
            sources.append(piece.source)
    held_slots = len(sources) if hold_posted_up else 0
    held_units = sum(source.data_credits() for source in sources) if hold_posted_up else 0
    if hot:
        env.log.info("hot reset of side %s at cycle %d", dname, env.cycle)
        lost = dside.hot_reset()
        await env.next_cycle()
        dside.link_down()
    else:
        env.log.info("link-down of side %s at cycle %d", dname, env.cycle)
        lost = dside.link_down()
    env.check(lost is partial, "the shim lost %r instead of the partial write" % lost)
    await env.cycles(80)

    # Clear the logs first, because the specification leaves open whether a discarded queued write is logged.
    await uside.apb.write(0x0200 + 0x100 * up, 0x8000_0000)
    env.log.info("writes toward side %s while it is down are dropped", dname)
    dropped = [uside.inject(random_write(up, max_bytes=128)) for _ in range(4)]
    await wait_ends(env, dropped)
    await env.cycles(40)
    await read_counters(env)

    # Predict the next advertisement
    if hold_posted_up:
        held_slots += 1
        held_units += partial.data_credits()
    expect = [clamp(64 - held_slots - PH_RES, PH_MIN, PH_MAX), clamp(1024 - held_units - PD_RES, PD_MIN, PD_MAX),
              NPH_INIT, NPD_INIT, 0, 0]
    env.log.info("side %s: %d slots and %d units held, expecting advertisement %s", dname, held_slots, held_units,
                 expect)
    if not hold_posted_up:
        await env.cycles(200)

    # Bring the side back and read its reset state
    dside.tx.mode[0] = "free"
    down_cycle = dside.link_down_cycle
    await dside.link_up()
    env.log.info("side %s link up at cycle %d, %d cycles after it went down, advertising %s", dname,
                 dside.link_up_cycle, dside.link_up_cycle - down_cycle, dside.init_values)
    # The advertisement is fixed when init_valid rises, so old writes that leave later are returned after link up
    floor = [PH_MIN, PD_MIN, NPH_INIT, NPD_INIT, 0, 0]
    env.check(all(low <= got <= high for low, got, high in zip(floor, dside.init_values, expect)),
              "%s: advertisement %s after the link-down, expected from %s to %s" % (
                  dname, dside.init_values, floor, expect))
    for number, offset in enumerate((0x04, 0x18, CAP_AER + 0x04)):
        dside.inject(config_read_raw(0, offset, RAW_TAG + number))
    await dside.apb.read(apb_base + 0x004)

    # Deliver the held writes
    if hold_posted_up:
        env.log.info("releasing side %s: %d writes from side %s still to deliver", uname,
                     len(env.scoreboard.posted[up]), dname)
        release_posted(uside)
    await env.quiesce()
    holds = ((dside.rx.limit[0] - dside.rx.consumed[0]) % 256, (dside.rx.limit[1] - dside.rx.consumed[1]) % 4096)
    env.check(holds == (PH_MAX, PD_MAX), "partner of side %s holds %d PH %d PD at quiescence, expected %d PH %d PD" % (
        (dname,) + holds + (PH_MAX, PD_MAX)))
    env.log.info("side %s: %d egress beats while down", dname, len(dside.down_egress))
    if hot:
        env.check(env.scoreboard.nullified[up] == 1, "side %s saw %d nullified writes, expected the partial one" % (
            uname, env.scoreboard.nullified[up]))

    # Measure from Bus Master Enable
    env.log.info("enumerating side %s again", dname)
    await dside.rc.enumerate(timeout=20, timeout_unit="us")
    device = dside.rc.find_device(DEVICE)
    env.check(device is not None, "%s: root complex did not find the function again" % dname)
    await device.enable_device()
    dside.device = device
    uside.inject(random_write(up, max_bytes=64))
    await env.quiesce()
    await read_counters(env)
    command = await config_read(env, down, 0x04)
    await config_write(env, down, 0x04, command | 0x4)
    bme = [raw for name, raw, outcome in env.model.outcomes if name == dname and raw.type == T.TYPE_CFG0
           and raw.has_data][-1]
    probe = uside.inject(T.mem_write(BAR2_BASE[up] + 0x100, bytes(range(64)), rid=0x0100))
    await env.quiesce()
    measured = probe.egress_first_beat - bme.done_cycle
    env.log.info("MEASURED %d cycles from Bus Master Enable set on side %s to the first forwarded write "
                 "(target %d)", measured, dname, BME_TARGET_CYCLES)
    env.check(measured <= BME_TARGET_CYCLES, "traffic resumed %d cycles after Bus Master Enable, target %d" % (
        measured, BME_TARGET_CYCLES))

    # Run traffic both ways again
    await open_windows(env, indices=(down,))
    await config_read(env, down, CAP_AER + 0x04)
    for number in range(20):
        env.a.inject(random_write(0, max_bytes=256))
        env.b.inject(random_write(1, max_bytes=256))
    await finish(env)


@cocotb.test()
async def test_link_down(dut):
    """Link-down of side b under posted traffic both ways, and its return."""
    env = Env(dut, watchdog=150000)
    await bring_up(env, mps=(2, 2))
    await containment(env, down=1, hot=False)


@cocotb.test()
async def test_hot_reset(dut):
    """Hot reset of side a under posted traffic, with a partial write cut through toward b."""
    env = Env(dut, watchdog=150000)
    await bring_up(env, mps=(2, 2))
    await containment(env, down=0, hot=True)


@cocotb.test()
async def test_second_link_down(dut):
    """Second link-down of side a before its reserve is whole; init_valid waits for old writes to drain."""
    env = Env(dut, watchdog=150000)
    await bring_up(env, mps=(2, 2))
    board = env.scoreboard
    side = env.a

    def held():
        """Writes from a still waiting toward b, and how many of them b has been granted."""
        sources = []
        for piece in board.posted[1]:
            if piece.source not in sources:
                sources.append(piece.source)
        granted = (env.b.tx.limit[0] - env.b.tx.consumed[0]) % 256 if env.b.tx.mode[0] == "starve" else len(sources)
        return sources, min(granted, len(sources))

    occupied = [0, 0]

    def bounds():
        """Free slots and units, counting a granted write as waiting (low) or as freed (high)."""
        sources, granted = held()
        slots = len(sources)
        data = sum(source.data_credits() for source in sources)
        freed = sum(source.data_credits() for source in sources[:granted])
        slots += occupied[0]
        data += occupied[1]
        return (64 - slots, 1024 - data), (64 - slots + granted, 1024 - data + freed)

    # Watch every advertisement while side a is down
    samples = {"valid": 0, "low": 0}
    violations = []
    faults = side.watch_advertisement()

    def watch(cycle):
        # Skip the first cycle of down, in which init_valid is still high from the old link
        if side.link or not watching or cycle < side.link_down_cycle + 2:
            return
        low, high = bounds()
        if not side.init_valid:
            samples["low"] += 1
            return
        samples["valid"] += 1
        ph, pd = side.last_init[:2]
        if high[0] < PH_MIN or high[1] < PD_MIN:
            violations.append("cycle %d: init_valid high with at most %d slots and %d units free, advertising "
                              "%d PH %d PD" % (cycle, high[0], high[1], ph, pd))
        elif not (PH_MIN <= ph <= high[0] and PD_MIN <= pd <= high[1]):
            violations.append("cycle %d: advertisement %d PH %d PD, allowed %d..%d PH and %d..%d PD" % (
                cycle, ph, pd, PH_MIN, high[0], PD_MIN, high[1]))
    watching = False
    env.hooks.append(watch)

    def expect_advertisement(what, fixed=None):
        """At a quiet point init_valid is high once the free space reaches the minimum. The advertisement is
        clamp(free - reserve, minimum, maximum) when it rises and then stays as it was."""
        low, high = bounds()
        env.check(low == high, "%s: a granted write has not left yet" % what)
        env.log.info("%s: %d slots and %d units free, init_valid %d, advertising %s", what, low[0], low[1],
                     side.init_valid, side.last_init[:4])
        if fixed is not None:
            env.check(side.init_valid and side.last_init == fixed, "%s: init_valid %d with %s, expected it high "
                      "with %s fixed" % (what, side.init_valid, side.last_init, fixed))
            return fixed
        valid = low[0] >= PH_MIN and low[1] >= PD_MIN
        env.check(side.init_valid == valid, "%s: init_valid %d with %d slots and %d units free" % (
            what, side.init_valid, low[0], low[1]))
        if not valid:
            return None
        expect = [clamp(low[0] - PH_RES, PH_MIN, PH_MAX), clamp(low[1] - PD_RES, PD_MIN, PD_MAX), NPH_INIT, NPD_INIT,
                  0, 0]
        env.check(side.last_init == expect, "%s: advertisement %s, expected %s" % (what, side.last_init, expect))
        return list(side.last_init)

    # Fill the ring toward b, leaving 4 slots and 33 units free
    # The first write is one unit, so the second down needs two drained writes before init_valid may rise.
    hold_posted(env.b)
    sizes = [16] + [256] * 56 + [512, 496, 496]
    fillers = [side.inject(T.mem_write(BAR2_BASE[0] + 0x200 * number, bytes([number]) * size, rid=0x0100))
               for number, size in enumerate(sizes)]
    await wait_ends(env, fillers)
    await env.cycles(60)
    env.check(len(held()[0]) == len(sizes), "%d of %d writes wait toward b" % (len(held()[0]), len(sizes)))

    # Take side a down and up once
    env.log.info("first link-down of side a at cycle %d", env.cycle)
    side.link_down()
    watching = True
    await env.cycles(200)
    expect_advertisement("after the first link-down")
    await side.link_up()
    watching = False
    env.log.info("side a up again, advertising %s", side.init_values)

    # Enumerate side a again
    await side.rc.enumerate(timeout=20, timeout_unit="us")
    device = side.rc.find_device(DEVICE)
    env.check(device is not None, "a: root complex did not find the function again")
    await device.enable_device()
    side.device = device
    await env.cycles(100)

    # Spend every posted header credit the partner holds
    # The window enables were reset with the link, so the credits are spent on BAR0 scratchpad writes. They
    # wait in the ring behind the held writes, because posted writes keep their order.
    held_ph = (side.rx.limit[0] - side.rx.consumed[0]) % 256
    held_pd = (side.rx.limit[1] - side.rx.consumed[1]) % 4096
    env.log.info("partner of side a holds %d PH and %d PD", held_ph, held_pd)
    env.check((held_ph, held_pd) == (side.init_values[0], side.init_values[1]),
              "partner holds %d PH %d PD after enumeration, advertised %s" % (held_ph, held_pd,
                                                                              side.init_values[:2]))
    base = env.model.function[0].bar_base(0)
    spend = [side.inject(T.mem_write(base + 0x500 + 4 * number, bytes([0xE0 + number]) * 4, rid=0x0100))
             for number in range(held_ph)]
    await wait_ends(env, spend)
    await env.cycles(60)
    occupied[:] = [len(spend), len(spend)]
    low, high = bounds()
    env.log.info("%d writes wait toward b and %d BAR0 writes behind them, %d slots and %d units free",
                 len(held()[0]), len(spend), low[0], low[1])

    # Take side a down before its reserve is whole
    env.log.info("second link-down of side a at cycle %d", env.cycle)
    side.link_down()
    watching = True
    await env.cycles(200)
    low, high = bounds()
    env.check(low[1] < PD_MIN, "the second link-down left %d slots and %d units free, so the buffer was not below "
              "the minimum" % low)
    fixed = expect_advertisement("after the second link-down")

    # Drain the old writes one at a time
    drained_after_rise = 0
    for step in range(5):
        before = board.matched[1]
        env.b.tx.limit[0] = (env.b.tx.limit[0] + 1) % 256
        await env.wait_for(lambda: board.matched[1] > before, 400, "a drained write on side b")
        await env.cycles(60)
        if fixed is not None:
            drained_after_rise += 1
        fixed = expect_advertisement("after %d drained writes" % (step + 1), fixed)
    env.log.info("side a down for %d cycles, init_valid low in %d and high in %d", env.cycle - side.link_down_cycle,
                 samples["low"], samples["valid"])
    env.check(samples["low"] > 0 and samples["valid"] > 0, "init_valid did not go from low to high while down")
    env.check(drained_after_rise > 0, "no write drained after init_valid rose")
    env.check(not violations, "%d advertisement violations while side a was down, first %s" % (
        len(violations), "; ".join(violations[:3])))
    env.check(not faults, "%d advertisement faults while side a was down, first in cycle %d: %s" % (
        (len(faults),) + (faults[0] if faults else (0, ""))))

    # Bring side a up and expect the space freed since the rise to come back
    await side.link_up()
    watching = False
    env.hooks.remove(watch)
    env.log.info("side a up again, advertising %s", side.init_values)
    await env.cycles(RETURN_CYCLES)
    low, high = bounds()
    expect = (min(low[0] - PH_RES, PH_MAX), min(low[1] - PD_RES, PD_MAX))
    holds = ((side.rx.limit[0] - side.rx.consumed[0]) % 256, (side.rx.limit[1] - side.rx.consumed[1]) % 4096)
    env.log.info("partner of side a holds %d PH %d PD %d cycles after link up, %d slots and %d units free",
                 *(holds + (RETURN_CYCLES,) + low))
    env.check(holds == expect, "partner of side a holds %d PH %d PD after link up, expected %d PH %d PD" % (
        holds + expect))

    # Deliver the rest and expect the whole buffer back
    release_posted(env.b)
    await finish(env)


@cocotb.test()
async def test_first_cycle_after_down(dut):
    """Configuration reads, a write and APB reads in the first cycle after each side's link-down or hot reset."""
    env = Env(dut, watchdog=150000)
    await bring_up(env, mps=(2, 2))
    for down, hot in ((1, False), (0, False), (1, True), (0, True)):
        up = 1 - down
        dside, uside = (env.a, env.b)[down], (env.a, env.b)[up]
        env.log.info("side %s: %s, then accesses in the first cycle of the new link", dside.name,
                     "hot reset" if hot else "link-down")
        if hot:
            dside.hot_reset()
            await env.next_cycle()
        dside.link_down()
        await env.cycles(100)

        # Queue first-cycle accesses
        reads = [dside.inject(config_read_raw(0, offset, RAW_TAG + number))
                 for number, offset in enumerate((0x04, 0x10, 0x18, CAP_EXP + 0x08))]
        tasks = []

        def first_cycle():
            write = uside.inject(random_write(up, max_bytes=64))
            reads.append(write)
            tasks.append(cocotb.start_soon(dside.apb.read((0x4000, 0x8000)[down] + 0x004)))
            tasks.append(cocotb.start_soon(uside.apb.read((0x4000, 0x8000)[up] + 0x004)))
        dside.on_link_up = first_cycle
        await dside.link_up()
        dside.on_link_up = None
        for task in tasks:
            await task
        await wait_ends(env, reads, 200)
        first = dside.link_up_cycle
        env.check(reads[0].first_beat_cycle == first and reads[-1].first_beat_cycle == first,
                  "first TLPs entered in cycles %s and %s, link up in cycle %d" % (
                      reads[0].first_beat_cycle, reads[-1].first_beat_cycle, first))
        for apb in (dside.apb, uside.apb):
            env.check(apb.last_start == first, "APB %s access started in cycle %s, link up in cycle %d" % (
                apb.prefix, apb.last_start, first))
        await env.quiesce()
        await read_counters(env)

        # Enumerate the side again
        await dside.rc.enumerate(timeout=20, timeout_unit="us")
        device = dside.rc.find_device(DEVICE)
        await device.enable_device()
        await device.set_master()
        await open_windows(env, indices=(down,))
    await finish(env)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """rst_n in mid-traffic, ports closed during reset, and accesses in the first cycle after it."""
    env = Env(dut, watchdog=100000)
    await bring_up(env)
    for number in range(30):
        env.a.inject(random_write(0))
        env.b.inject(random_write(1, max_bytes=128))
    await env.cycles(60)
    env.log.info("asserting rst_n in mid-traffic at cycle %d", env.cycle)

    closed = []
    first = {}

    def watch(cycle):
        if env.in_reset:
            closed.append((int(dut.s_rx_a_ready.value), int(dut.s_rx_b_ready.value),
                           int(dut.s_apb_a_pready.value), int(dut.s_apb_b_pready.value),
                           int(dut.m_tx_a_valid.value), int(dut.m_tx_b_valid.value)))
        elif not first:
            first.update(cycle=cycle, ready=(int(dut.s_rx_a_ready.value), int(dut.s_rx_b_ready.value)),
                         links=(int(env.a.link), int(env.b.link)))
        elif "next" not in first:
            first["next"] = (int(dut.s_rx_a_ready.value), int(dut.s_rx_b_ready.value))
    env.hooks.append(watch)
    task = cocotb.start_soon(env.reset(12))
    await env.next_cycle()
    dut.s_apb_a_psel.value = 1
    dut.s_apb_a_penable.value = 1
    dut.s_apb_a_pwrite.value = 0
    reads = [cocotb.start_soon(env.a.apb.read(0x0010)), cocotb.start_soon(env.b.apb.read(0x0000))]
    await task
    release = env.cycle
    busy = [entry for entry in closed[2:] if any(entry)]
    env.check(not busy, "ports active during reset (rx ready a/b, pready a/b, tx valid a/b): %s" % busy[:3])

    env.log.info("APB accesses start in the first cycle after reset (cycle %d)", release)
    for task in reads:
        await task
    env.hooks.remove(watch)
    for apb in (env.a.apb, env.b.apb):
        env.check(apb.last_start == release, "APB %s access started in cycle %s, reset ended in %d" % (
            apb.prefix, apb.last_start, release))
    env.log.info("receive ready (a, b) in cycle %d, the first after reset: %s", first["cycle"], first["ready"])
    # A receive stream takes beats from the first cycle after reset while its link is up
    env.check(first["ready"] == first["links"],
              "receive ready (a, b) %s in the first cycle after reset with links %s, %s in the next" % (
                  first["ready"], first["links"], first.get("next")))
    await env.wait_for(lambda: env.a.init_valid and env.b.init_valid, INIT_VALID_CYCLES - (env.cycle - release),
                       "m_rxfc_init_valid within %d cycles of reset" % INIT_VALID_CYCLES)
    await program_ids(env)
    await env.link_up()
    for side in (env.a, env.b):
        env.check(side.init_values == INIT_ADVERTISEMENT, "%s: advertisement after reset %s" % (
            side.name, side.init_values))
    env.a.inject(T.mem_write(0x1000, b"\x99" * 16, rid=0x0100))
    await finish(env)


@cocotb.test()
async def test_latency(dut):
    """64-byte posted write, empty queues: first ingress beat to first egress beat (target 16)."""
    env = Env(dut, watchdog=50000)
    await bring_up(env, mps=(2, 2))
    results = []
    for number in range(8):
        write = T.mem_write(BAR2_BASE[number % 2] + 0x40 * (number + 1), bytes(range(64)), rid=0x0100)
        (env.a, env.b)[number % 2].inject(write)
        await env.quiesce()
        results.append(env.scoreboard.latency[-1])
    env.log.info("64-byte write latency in cycles: %s", results)
    worst = max(results)
    env.log.info("MEASURED latency %d cycles (target 16 or fewer)", worst)
    env.check(worst <= 16, "64-byte write latency %d cycles exceeds the target of 16" % worst)
    await finish(env)


@cocotb.test()
async def test_throughput(dut):
    """256-byte writes both ways at once with free credits (target 32 GB/s each at 400 MHz)."""
    env = Env(dut, watchdog=60000)
    await bring_up(env, mps=(1, 1))
    count = 240
    for number in range(count):
        env.a.inject(T.mem_write(BAR2_BASE[0] + 0x100 * (number % 4096), bytes([number & 0xFF]) * 256, rid=0x0100))
        env.b.inject(T.mem_write(BAR4_BASE[1] + 0x100 * (number % 4096), bytes([~number & 0xFF]) * 256, rid=0x0208))
    start = env.cycle
    await env.quiesce(max_cycles=20000)
    for index, name in ((1, "A2B"), (0, "B2A")):
        board = env.scoreboard
        cycles = board.last_cycle[index] - board.first_cycle[index] + 1
        rate = board.payload_bytes[index] / (cycles * 2.5e-9) / 1e9
        env.log.info("MEASURED %s: %d bytes in %d cycles, %.1f GB/s (target 32)", name,
                     board.payload_bytes[index], cycles, rate)
        env.check(rate >= 32.0, "%s throughput %.1f GB/s is below 32 GB/s" % (name, rate))
    await finish(env)


WIN_CTRL = 0x004
XLAT2_LO = 0x010
XLAT2_HI = 0x014
ALLOW2_SLOT3 = 0x18C
RACE_OFFSETS = range(-4, 25)
SETTLE_CYCLES = 64


def queue_apb(driver, address, data=None, check=True):
    """Queue an APB access without waiting, so that both ports can start in one cycle."""
    item = {"write": data is not None, "addr": address, "data": data or 0, "strb": 0xF if data is not None else 0,
            "event": Event(), "rdata": None, "slverr": None}
    if not check:
        item["nocheck"] = True
    driver.queue.append(item)
    return item


def host_write(env, offset, value):
    """BAR0 write of one DW from side A's host, register byte 0 first on the wire."""
    return T.mem_write(bar0(env, 0) + offset, value.to_bytes(4, "little"), rid=0x0000)


async def read_both_ports(env, offsets, check):
    """Read each register through both APB ports, starting in the same cycle."""
    values = []
    for offset in offsets:
        items = [queue_apb(apb, 0x4000 + offset, check=check) for apb in (env.a.apb, env.b.apb)]
        for item in items:
            await item["event"].wait()
        env.check(items[0]["start"] == items[1]["start"], "APB reads of 0x%03x started in cycles %d and %d" % (
            offset, items[0]["start"], items[1]["start"]))
        env.check(items[0]["rdata"] == items[1]["rdata"], "APB A reads 0x%08x and APB B 0x%08x at 0x%03x" % (
            items[0]["rdata"], items[1]["rdata"], offset))
        values.append(items[0]["rdata"])
    return tuple(values)


async def race(env, writes, offset, host_gap=0):
    """Start both APB writers offset cycles after the host's first beat and return the writer that ended last."""
    host = [host_write(env, register, value) for register, value in writes["host"]]
    apb_items = []

    def start_apb():
        for name in ("a", "b"):
            driver = env.sides[name].apb
            apb_items.extend(queue_apb(driver, 0x4000 + register, value) for register, value in writes["apb_" + name])

    async def start_host():
        for number, raw in enumerate(host):
            if number and host_gap:
                await env.cycles(host_gap)
            env.a.inject(raw)

    # Launch the three writers
    if offset >= 0:
        task = cocotb.start_soon(start_host())
        await env.cycles(offset)
        start_apb()
    else:
        start_apb()
        await env.cycles(-offset)
        task = cocotb.start_soon(start_host())
    await task
    for item in apb_items:
        await item["event"].wait()
    await wait_ends(env, host, 200)
    await env.cycles(SETTLE_CYCLES)
    seen_offset = apb_items[0]["start"] - host[0].done_cycle
    latency = [item["cycle"] - item["start"] for item in apb_items]

    # Judge the outcome against the model
    registers = [register for register, _ in writes["host"]]
    observed = await read_both_ports(env, registers, check=False)
    function = env.model.function[0]
    candidates = {}
    for writer, items in writes.items():
        for register, value in items:
            function.bar0_write(register, value, writer)
        candidates[writer] = tuple(function.bar0_read(register) for register in registers)
    winners = [writer for writer, values in candidates.items() if values == observed]
    env.check(len(winners) == 1, "offset %d: registers %s hold %s, expected one writer's values of %s" % (
        seen_offset, ["0x%03x" % r for r in registers], ["0x%08x" % v for v in observed],
        {w: ["0x%08x" % v for v in c] for w, c in candidates.items()}))
    winner = winners[0]
    for register, value in writes[winner]:
        function.bar0_write(register, value, winner)
    env.log.info("offset %3d: %s last, APB latency %s", seen_offset, winner, latency)
    env.cover["same-register race, %s last" % winner] += 1

    # Read back through every port
    await read_both_ports(env, registers, check=True)
    for register in registers:
        await bar0_read(env, 0, register)
    return winner, sum(latency)


@cocotb.test()
async def test_same_register(dut):
    """APB A, APB B and host A write one register at once; one value wins and every port agrees."""
    env = Env(dut, watchdog=150000)
    await bring_up(env)
    outcomes = {}
    delayed = []

    async def sweep(make_writes, host_gap=lambda number: 0, after=None):
        latencies = []
        for number, offset in enumerate(RACE_OFFSETS):
            winner, latency = await race(env, make_writes(number), offset, host_gap(number))
            outcomes.setdefault(winner, []).append(offset)
            latencies.append((offset, latency))
            if after is not None:
                await after(number)
        fastest = min(latency for _, latency in latencies)
        delayed.extend(offset for offset, latency in latencies if latency > fastest)

    def allow_writes(number):
        return {writer: [(ALLOW2_SLOT3, 0x8000_0000 | (tag << 12) | number)]
                for tag, writer in enumerate(("apb_a", "apb_b", "host"), 1)}

    def win_ctrl_writes(number):
        return {writer: [(WIN_CTRL, (number + tag) % 8)] for tag, writer in enumerate(("apb_a", "apb_b", "host"))}

    def xlat_writes(number):
        return {writer: [(XLAT2_LO, (tag << 28) | (number << 20)), (XLAT2_HI, (tag << 8) | number)]
                for tag, writer in enumerate(("apb_a", "apb_b", "host"), 1)}

    async def forward_through_bar2(number):
        env.a.inject(T.mem_write(BAR2_BASE[0] + 0x100 * number, bytes(range(32)), rid=ALLOWED_RIDS[0]))
        await env.quiesce()

    env.log.info("ALLOW2[3] of function A")
    await sweep(allow_writes)

    env.log.info("WIN_CTRL of function A")
    await sweep(win_ctrl_writes)
    await env.a.apb.write(0x4000 + WIN_CTRL, 0x6)

    # Interleave LO and HI of three writers, then forward a write through the new base
    env.log.info("XLAT2 of function A, LO then HI from each writer")
    await sweep(xlat_writes, host_gap=lambda number: number % 4, after=forward_through_bar2)

    for writer, offsets in sorted(outcomes.items()):
        env.log.info("%s was last in %d rounds, offsets %s", writer, len(offsets), offsets)
    env.log.info("APB writes delayed by the host access at offsets %s", delayed)
    await finish(env)
