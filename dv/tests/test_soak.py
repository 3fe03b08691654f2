# Random soak test

import os
import random

import cocotb

import test_contain
from tb import tlp as T
from tb.bringup import (attach_memory, bar0_write, bring_up, finish, lut_write, random_write, set_device_control,
                        BAR2_BASE, XLAT2, XLAT4)
from tb.contain import (Answers, check_idle_occupancy, counter_raw, occupancy, program_timeouts, relink, take_down)
from tb.env import Env
from tb.model import EVT_ECC_UNCOR, VECTOR_ERROR
from tb.msix import enable_msix, HOST_RID, SPAD, VECTOR_MAP
from tb.soak import (FaultPeer, Injector, Stimulus, enable_ido, map_segments, open_lookup_again, rewrite_lut,
                     sync_ecc_counters, REQUESTERS)

ROUNDS = int(os.environ.get("MKB_SOAK_ROUNDS", "2"))
TIMEOUT_US = 10
QUARANTINE_US = 10
CYCLES_PER_US = 400
FLUSH_CYCLES = 2048
# Requester MPS and egress MRRS per side (A, B), so that writes toward B split and reads are cut both ways
MPS = (512, 256)
MRRS = (256, 512)
VECTORS = range(4)
PARKED_VECTOR = 31
SLOW_TAIL_CYCLES = 60
# More writes than the 63 PH and 992 PD advertised, and more BAR0 reads than the 32 NPH
FLOOD_WRITES = 70
FLOOD_READS = 40
FLOOD_CYCLES = 400
FLOOD_LARGE_READS = 4
# Writes of 256 bytes run out of PD first, writes of 16 bytes out of PH
FLOOD_SIZES = (256, 16)
# Small transmit credit windows, so that withholding returns soon stalls each type
TX_CREDITS = (16, 256, 8, 64, 16, 128)
MAPPED_SEGMENTS = 40
REWRITTEN_SEGMENTS = 2


async def soak_setup(env):
    """Both sides up with all three windows, IDO, four MSI-X vectors, short timeouts and finite credits."""
    attach_memory(env)
    for side in (env.a, env.b):
        side.tx_fc_init = list(TX_CREDITS)
        side.tx_fc_inf = (False,) * 6
    await bring_up(env, mps=tuple(size.bit_length() - 8 for size in MPS))
    targets = []
    for index in range(2):
        targets.append(await map_segments(env, index, MAPPED_SEGMENTS))
        await side_setup(env, index)
    await program_timeouts(env, timeout_us=TIMEOUT_US, quarantine_us=QUARANTINE_US, mode=random.randrange(4))
    await env.quiesce()
    return targets


async def side_setup(env, index):
    await set_device_control(env, index, mps=MPS[index], mrrs=MRRS[index])
    await enable_ido(env, index)
    await enable_msix(env, index, vectors=VECTORS)
    # Park the error vector on a masked one, because the model predicts a timeout only when its window closes
    await bar0_write(env, index, VECTOR_MAP + 4 * VECTOR_ERROR, PARKED_VECTOR)


async def bring_back(env, index):
    """Relink a side that went down and restore what its function lost."""
    await relink(env, index, mps=MPS[index], mrrs=MRRS[index])
    await open_lookup_again(env, index)
    await side_setup(env, index)


async def credit_weather(env, stop):
    """Withhold the returns of one transmit credit type on one side at a time, then release them.

    The limit is never lowered, because a credit limit that goes back is not legal on a link.
    """
    while not stop():
        side = random.choice((env.a, env.b))
        kind = random.choice((0, 1, 2, 4, 5))
        if side.link:
            side.tx.mode[kind] = "starve"
        await env.cycles(random.randint(100, 400))
        side.tx.mode[kind] = "free"
        side.tx.release(kind)
        await env.cycles(random.randint(100, 400))


async def flood(env, stimulus, index, size):
    """Writes toward a peer that withholds PH, BAR0 and window reads whose completions wait for CPLH and CPLD,
    and reads from the peer with Relaxed Ordering or ID-based Ordering whose completions may pass the writes.

    The receive side then runs out of PH (small writes) or PD (large writes) and NPH credits, and the transmit
    side stalls on PH, CPLH and CPLD.
    """
    side, peer = (env.a, env.b)[index], (env.a, env.b)[1 - index]
    env.log.info("flood from side %s with writes of %d bytes", side.name, size)
    peer.tx.mode[0] = "starve"
    side.tx.mode[4] = "starve"
    side.tx.mode[5] = "starve"
    for _ in range(FLOOD_WRITES):
        side.inject(random_write(index, size=size, max_bytes=size, rids=REQUESTERS))
    for _ in range(FLOOD_READS):
        side.inject(T.mem_read(env.model.function[index].bar_base(0) + SPAD, 4, rid=HOST_RID,
                               tag=stimulus.take_tag(index, HOST_RID)))
    for number in range(FLOOD_LARGE_READS):
        rid = random.choice(REQUESTERS)
        read = T.mem_read(BAR2_BASE[index] + 0x80000 + 0x1000 * number, 1024, rid=rid,
                          tag=stimulus.take_tag(index, rid))
        read.side = index
        stimulus.reads.append(side.inject(read))
        rid = random.choice(REQUESTERS)
        read = T.mem_read(BAR2_BASE[1 - index] + 0x90000 + 0x1000 * number, 256, rid=rid,
                          tag=stimulus.take_tag(1 - index, rid), attr=random.choice((T.ATTR_RO, T.ATTR_IDO)))
        read.side = 1 - index
        stimulus.reads.append(peer.inject(read))
    await env.cycles(FLOOD_CYCLES)
    for other, kind in ((peer, 0), (side, 4), (side, 5)):
        other.tx.mode[kind] = "free"
        other.tx.release(kind)
    await env.quiesce(max_cycles=20000)


async def lut_churn(env, targets, stop):
    """Rewrite the reserved lookup-table entries over APB while writes hit their segments."""
    flip = 0
    while not stop():
        index = random.randrange(2)
        side = (env.a, env.b)[index]
        segment = random.choice(sorted(targets[index])[:REWRITTEN_SEGMENTS])
        if side.link and not side.down_noted:
            for _ in range(6):
                side.inject(stimulus_lut_write(env, index, segment))
            await env.cycles(random.randint(0, 40))
            alternate = random.choice((XLAT2, XLAT4))[index] + 0x1000 * random.randrange(16, 200)
            await rewrite_lut(env, index, segment, alternate if flip % 2 == 0 else targets[index][segment])
            for _ in range(4):
                side.inject(stimulus_lut_write(env, index, segment))
            flip += 1
        await env.cycles(random.randint(200, 600))


def stimulus_lut_write(env, index, segment):
    return lut_write(env, index, segment=segment, max_bytes=env.model.function[index].host_mps_bytes(),
                     rids=REQUESTERS)


@cocotb.test()
async def test_soak(dut):
    """Random traffic both ways with peer faults, buffer errors, rewrites, doorbells and link events."""
    env = Env(dut, watchdog=120000 + 60000 * ROUNDS)
    targets = await soak_setup(env)
    injector = Injector(env)
    peers = (FaultPeer(env, env.a), FaultPeer(env, env.b))
    for side in (env.a, env.b):
        side.cpl_delay = (0, 300)
    env.a.cpl_split_rcb = 64
    env.b.cpl_split_rcb = 128
    answers = (Answers(env, env.a), Answers(env, env.b))
    stimulus = Stimulus(env, targets, [sorted(mapped)[:REWRITTEN_SEGMENTS] for mapped in targets])
    downs = []
    stop = []
    weather = cocotb.start_soon(credit_weather(env, lambda: bool(stop)))
    churn = cocotb.start_soon(lut_churn(env, targets, lambda: bool(stop)))
    kinds = injector.kinds()
    env.log.info("error kinds: %s", kinds)

    modes = random.sample(range(4), 4)
    for number in range(ROUNDS):
        mode = modes[number % 4]
        await program_timeouts(env, mode=mode)
        env.log.info("round %d: CPL_MODE %d", number + 1, mode)

        # A slow cut-through write whose last ring line gets a double-bit error
        index = random.randrange(2)
        payload = bytes(random.getrandbits(8) for _ in range(256))
        slow = T.mem_write(BAR2_BASE[index] + 0x40000 + 0x1000 * number, payload, rid=REQUESTERS[0])
        slow.tail_delay = SLOW_TAIL_CYCLES
        await injector.corrupt_write(index, slow)

        # Fill one side's receive buffers while the other side withholds credits
        await flood(env, stimulus, random.randrange(2), FLOOD_SIZES[number % 2])

        # Traffic with errors in every buffer, and one in the next piece record written meanwhile
        stimulus.burst(random.randint(20, 40))
        traffic_over = []
        record = cocotb.start_soon(injector.inject_record(lambda: bool(traffic_over)))
        for unit, direction, bits in random.sample(kinds, min(len(kinds), 4)):
            await env.cycles(random.randint(20, 200))
            await injector.inject(unit, direction, bits)
        stimulus.burst(random.randint(10, 30))
        await env.cycles(random.randint(100, 500))
        traffic_over.append(True)
        await record

        # A link-down or hot reset under traffic
        index = random.randrange(2)
        hot = random.random() < 0.5
        side = (env.a, env.b)[index]
        env.log.info("round %d: %s of side %s", number + 1, "hot reset" if hot else "link-down", side.name)
        down = await take_down(env, index, hot)
        # A hot reset side is down only from the cycle after the pulse, so a TLP that starts in the pulse
        # cycle still went out on the live link
        downs.append((index, down + 1 if hot else down))
        stimulus.burst(random.randint(5, 15))
        await env.cycles(FLUSH_CYCLES)
        await bring_back(env, index)
        stimulus.burst(random.randint(10, 20))
        await env.quiesce(max_cycles=40000)
        env.log.info("round %d done, functional coverage so far: %s", number + 1, env.fcov.describe())

    # Let everything end, then check the invariants
    stop.append(True)
    await weather
    await churn
    for side in (env.a, env.b):
        for kind in range(6):
            side.tx.mode[kind] = "free"
            side.tx.release(kind)
    stimulus.burst(20, doorbells=False)
    await env.quiesce(max_cycles=40000)
    for peer in peers:
        env.log.info("side %s fault peer took %d reads: %s", peer.side.name, len(peer.faults),
                     sorted({fault for fault, _ in peer.faults}))
        peer.stop()
    test_contain.check_reads(env, stimulus, answers, downs)
    for direction in ("a2b", "b2a"):
        writes, pieces = injector.failed(direction)
        env.log.info("%s: %d writes and %d reads exposed to double-bit errors, %d writes and %d pieces arrived "
                     "poisoned or nullified", direction, len(injector.marked[direction]),
                     len(injector.tracked[direction]), writes, pieces)
    await sync_ecc_counters(env, injector, counter_raw)
    for direction in ("a2b", "b2a"):
        writes, pieces = injector.failed(direction)
        ingress = 0 if direction == "a2b" else 1
        if writes:
            env.check(env.model.counters[ingress][EVT_ECC_UNCOR] > 0, "%s: %d writes arrived poisoned or nullified, but side %s "
                      "counted no uncorrectable error" % (direction, writes, "ab"[ingress]))
        if pieces:
            env.check(env.model.counters[1 - ingress][EVT_ECC_UNCOR] > 0, "%s: %d pieces arrived poisoned, but side %s "
                      "counted no uncorrectable error" % (direction, pieces, "ab"[1 - ingress]))

    # Tags in quarantine must be freed within two periods
    quarantined = [(await occupancy(env, direction)).tags_quarantined for direction in range(2)]
    if any(quarantined):
        env.log.info("tags in quarantine %s, waiting two periods", quarantined)
        await env.cycles(2 * QUARANTINE_US * CYCLES_PER_US + 200)
    await check_idle_occupancy(env)
    await finish(env)


@cocotb.test()
async def test_contain_random_seed_10(dut):
    """The containment test on seed 10, where a completion arrives in the cycle before the peer's link-down."""
    os.environ["MKB_SEED"] = "10"
    await test_contain.test_contain_random.func(dut)


@cocotb.test()
async def test_soak_seed_2(dut):
    """The soak on stimulus seed 2, where a ring error in round 1 nullifies the first piece of a split write."""
    os.environ["MKB_SEED"] = "2"
    await test_soak.func(dut)
