# Requests toward a side that is not usable

import cocotb

from tb import tlp as T
from tb.bringup import config_write, finish, set_device_control, ALLOWED_RIDS, BAR2_BASE, DEVICE, XLAT2
from tb.contain import (Answers, UsableMonitor, check_completion_set, check_idle_occupancy, contain_setup, occupancy,
                        relink, set_bus_master, wait_answers, CMD_MEMORY)
from tb.env import Env
from tb.peer import Responder

MPS = 256
MRRS = 128
A2B = 0
READ_BYTES = 4096
READS = 8
FIRST_TAG = 0x40
# Sub-requests that leave on b before the down event
LEFT_BEFORE_DOWN = 12
ANSWER_DELAY = (2000, 3000)
FLUSH_BOUND_CYCLES = 2048
SAMPLE_CYCLES = 6
WATCH_CYCLES = 1500
SHORT_BYTES = 300
SHORT_OFFSET = 0x6C
SHORT_READS = 8
LONG_READS = 4


class Tags:
    """Requester ID and tag pairs for raw reads from a."""

    def __init__(self):
        self.next = FIRST_TAG

    def read(self, offset, size):
        tag = self.next
        self.next += 1
        return T.mem_read(BAR2_BASE[0] + offset, size, rid=ALLOWED_RIDS[0], tag=tag)


def departures(env):
    return len(env.scoreboard.tags[1])


def down_behind_request(env, side, placed, on_down):
    """Hook that takes side down right after the first cycle in which a sub-request ended there.

    It runs after the cycle's sample, so it takes the side down at once, as the shim does for a link-down asked for
    before the sample. placed gets that cycle and then the level of link_up in the next cycle.
    """
    def hook(cycle):
        if placed:
            placed.append(int(side.link_sig.value))
            env.hooks.remove(hook)
            return
        if any(sub.departed == cycle for sub in env.scoreboard.tags[1].values()):
            placed.append(cycle)
            on_down()
            side.link_down()
            side._take_down()
    return hook


async def reads_toward_b(env, tags, offset):
    reads = [env.a.inject(tags.read(offset + READ_BYTES * number, READ_BYTES)) for number in range(READS)]
    env.log.info("%d reads of %d bytes from a toward b", READS, READ_BYTES)
    await env.wait_for(lambda: departures(env) >= LEFT_BEFORE_DOWN, 4000,
                       "%d sub-requests on b" % LEFT_BEFORE_DOWN)
    return reads


async def enumerate_again(env, index):
    side = (env.a, env.b)[index]
    await side.rc.enumerate(timeout=20, timeout_unit="us")
    device = side.rc.find_device(DEVICE)
    env.check(device is not None, "%s: root complex did not find the function again" % side.name)
    await device.enable_device()
    side.device = device
    return device


@cocotb.test()
async def test_hot_reset_queued_reads(dut):
    """A hot reset pulse of b with split reads queued toward it: no request leaves on b until b is usable again."""
    env = Env(dut, watchdog=120000)
    await contain_setup(env, mps=MPS, mrrs=MRRS)
    monitor = UsableMonitor(env)
    answers = Answers(env, env.a)
    responder = Responder(env, env.b, delay=ANSWER_DELAY, mps=MPS)
    tags = Tags()

    # Pulse hot reset of b once a few sub-requests have left
    reads = await reads_toward_b(env, tags, 0)
    env.log.info("hot reset pulse of b at cycle %d, %d sub-requests sent", env.cycle + 1, departures(env))
    responder.stop()
    env.b.hot_reset()
    await env.next_cycle()
    pulse = env.cycle
    await wait_answers(env, answers, reads, FLUSH_BOUND_CYCLES, "the flush answers on a")
    await env.cycles(WATCH_CYCLES)
    env.log.info("b watched for %d cycles after the pulse", env.cycle - pulse)

    # Bring b back and read through it again
    env.b.link_down()
    await env.cycles(SAMPLE_CYCLES)
    await relink(env, 1, mps=MPS, mrrs=MRRS, windows=False)
    before = len(monitor.requests[1])
    responder = Responder(env, env.b, delay=(20, 200), mps=MPS)
    fresh = [env.a.inject(tags.read(0x20000 + 0x200 * number, 512)) for number in range(READS)]
    await env.quiesce()
    env.check(len(monitor.requests[1]) > before, "no request left on b after it was usable again")

    # Every read ends in exactly one completion set
    for raw in reads + fresh:
        check_completion_set(env, raw, answers.of(raw))
    await check_idle_occupancy(env)
    responder.stop()
    monitor.stop()
    await finish(env)


@cocotb.test()
async def test_departure_after_down(dut):
    """b goes down in the cycle after a sub-request's last beat and up at once: A2B tags are free within the flush bound."""
    env = Env(dut, watchdog=120000)
    await contain_setup(env, mps=MPS, mrrs=MRRS)
    monitor = UsableMonitor(env)
    answers = Answers(env, env.a)
    responder = Responder(env, env.b, delay=ANSWER_DELAY, mps=MPS)
    tags = Tags()

    # Take b down right behind a sub-request
    reads = await reads_toward_b(env, tags, 0)
    placed = []
    env.hooks.append(down_behind_request(env, env.b, placed, responder.stop))
    await env.wait_for(lambda: len(placed) == 2, 2000, "a sub-request ending on b")
    down = placed[0] + 1
    env.check(placed[1] == 0, "link_up_b is high in cycle %d, the cycle after a sub-request ended" % down)
    env.log.info("link_up_b low from cycle %d, behind the sub-request that ended in cycle %d", down, placed[0])

    # Up as soon as init_valid rises, then enumerated
    await env.b.link_up()
    env.log.info("link_up_b high again in cycle %d", env.b.link_up_cycle)
    enumeration = cocotb.start_soon(enumerate_again(env, 1))
    await wait_answers(env, answers, reads, FLUSH_BOUND_CYCLES, "the flush answers on a")
    await env.cycles(down + FLUSH_BOUND_CYCLES - env.cycle)
    seen = await occupancy(env, A2B)
    env.log.info("A2B occupancy %d cycles after the down: %r", env.cycle - down, seen)
    env.check((seen.tags_busy, seen.tags_quarantined) == (0, 0),
              "A2B occupancy %d cycles after b went down: %r, expected no tag in use" % (env.cycle - down, seen))

    # Finish the enumeration and check the answers
    await enumeration
    await set_device_control(env, 1, mps=MPS, mrrs=MRRS)
    await set_bus_master(env, 1)
    await env.quiesce()
    for raw in reads:
        check_completion_set(env, raw, answers.of(raw))
    await check_idle_occupancy(env)
    monitor.stop()
    await finish(env)


@cocotb.test()
async def test_cut_after_peer_returns(dut):
    """Reads that wait while b is down are cut with the MRRS b has when they are forwarded."""
    env = Env(dut, watchdog=150000)
    await contain_setup(env, mps=MPS, mrrs=MRRS, mode=1)
    monitor = UsableMonitor(env)
    answers = Answers(env, env.a)
    tags = Tags()
    seen_b = []
    original = env.b.tx.on_tlp

    def record(raw):
        if raw.type == T.TYPE_MEM and not raw.has_data:
            seen_b.append(raw)
        original(raw)
    env.b.tx.on_tlp = record

    # b down and a's transmit port held
    env.b.link_down()
    await env.cycles(200)
    env.a.tx.stall_cycles = 1 << 30
    longs = [env.a.inject(tags.read(READ_BYTES * number, READ_BYTES)) for number in range(LONG_READS)]
    shorts = [env.a.inject(tags.read(0x10000 + 0x1000 * number + SHORT_OFFSET, SHORT_BYTES))
              for number in range(SHORT_READS)]
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in longs + shorts), 2000, "the reads to enter")
    env.log.info("%d reads of %d bytes and %d of %d bytes at offset %#x wait while b is down", LONG_READS, READ_BYTES,
                 SHORT_READS, SHORT_BYTES, SHORT_OFFSET)
    await env.cycles(200)

    # b comes up: enumeration, MRRS, then Bus Master Enable
    await env.b.link_up()
    await enumerate_again(env, 1)
    await config_write(env, 1, 0x04, CMD_MEMORY)
    await set_device_control(env, 1, mps=MPS, mrrs=MRRS)
    await set_bus_master(env, 1)
    env.log.info("b usable with MRRS %d in cycle %d, a's transmit port released", MRRS, env.cycle)
    env.a.tx.stall_cycles = 0
    await env.quiesce(max_cycles=20000)

    # Every sub-request fits the MRRS, and a short read's first one ends at the 128-byte boundary
    for raw in seen_b:
        env.check(4 * raw.length <= MRRS, "b: %r asks for %d bytes, above the MRRS of %d" % (
            raw, 4 * raw.length, MRRS))
    forwarded = 0
    for raw in shorts:
        low = XLAT2[0] + (T.parse(raw.dws)["address"] - BAR2_BASE[0])
        subs = sorted((sub for sub in seen_b if low & ~3 <= T.parse(sub.dws)["address"] < low + SHORT_BYTES),
                      key=lambda sub: T.parse(sub.dws)["address"])
        if not subs:
            continue
        forwarded += 1
        first = T.parse(subs[0].dws)
        env.check((first["address"], 4 * first["length"]) == (low, 0x80 - SHORT_OFFSET),
                  "%r: first sub-request of %d bytes at %#x, expected %d bytes at %#x" % (
                      raw, 4 * first["length"], first["address"], 0x80 - SHORT_OFFSET, low))
    env.log.info("%d of %d short reads were forwarded, %d sub-requests on b", forwarded, SHORT_READS, len(seen_b))
    env.check(forwarded, "no short read was forwarded to b")
    for raw in longs + shorts:
        check_completion_set(env, raw, answers.of(raw))
    monitor.stop()
    await finish(env)
