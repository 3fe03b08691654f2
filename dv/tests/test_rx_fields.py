# Receive fields: poison, digest and TLP prefixes

import random

import cocotb

from tb import tlp as T
from tb.bringup import bring_up, config_read, finish, random_write, read_counters, read_raw, BAR2_BASE, ALLOWED_RIDS
from tb.env import Env
from tb.shim import PrefixedTlp
from test_aer import HEADER_LOG, STRANGER, aer_setup, check_aer, clear_aer

POISONED_WRITES = 64
MAX_BEAT_GAP = 8
MAX_TAIL_DELAY = 40
RETURN_CYCLES = 64
RAW_TAG = 0x80

APB_ERR_FIRST = 0x200
APB_ERR_FIRST_HDR0 = 0x204
APB_ERR_LAST_HDR0 = 0x218
ERR_CLEAR = 1 << 31
DW0_TD = 1 << 15
DIGEST = 0x5A5A_C3C3

END_END_PREFIX = 0x9000_1234
LOCAL_PREFIX = 0x8E00_5678


async def clear_logs(env, index):
    await env.a.apb.write(APB_ERR_FIRST + 0x100 * index, ERR_CLEAR)


async def read_log_dw0(env, index):
    first, _ = await read_raw(env, APB_ERR_FIRST_HDR0 + 0x100 * index)
    last, _ = await read_raw(env, APB_ERR_LAST_HDR0 + 0x100 * index)
    return first, last


@cocotb.test()
async def test_poisoned_cut_through(dut):
    """Poisoned writes of 1 to 512 bytes at MPS 512 whose payload beats arrive with gaps, both ways."""
    env = Env(dut, watchdog=150000)
    await bring_up(env, mps=(2, 2))

    # Vary the gap after every payload beat
    def vary(cycle):
        for side in (env.a, env.b):
            side.rx.beat_gap = random.randint(1, MAX_BEAT_GAP)
    env.hooks.append(vary)

    # Queue poisoned writes on both sides
    for index, side in enumerate((env.a, env.b)):
        for _ in range(POISONED_WRITES):
            size = random.choice((random.randint(1, 512), random.randint(100, 512), 512))
            raw = random_write(index, size=size)
            raw.dws[0] |= 1 << 14
            raw.tail_delay = random.choice((0, random.randint(1, MAX_TAIL_DELAY)))
            side.inject(raw)
    env.log.info("%d poisoned writes queued on each side", POISONED_WRITES)
    await env.quiesce(max_cycles=20000)
    env.hooks.remove(vary)
    env.log.info("egress matched a %d, b %d", env.scoreboard.matched[0], env.scoreboard.matched[1])
    await finish(env)


@cocotb.test()
async def test_logged_digest(dut):
    """Requests with TD and a digest are logged with TD set, and a forwarded one leaves without TD or digest."""
    env = Env(dut, watchdog=150000)
    aer = await aer_setup(env)

    # Build the logged requests
    write_miss = T.mem_write(0x7F00_0000, bytes(range(4)), rid=ALLOWED_RIDS[0], td=1)
    env.check(write_miss.dws[0] == 0x4000_8001, "stimulus: DW0 %08x" % write_miss.dws[0])
    read_miss = T.mem_read(0x7F00_0000, 64, rid=ALLOWED_RIDS[0], tag=RAW_TAG)
    read_miss.dws[0] |= DW0_TD
    read_miss.dws.append(DIGEST)
    write_stranger = T.mem_write(BAR2_BASE[0] + 0x2000, bytes(range(16)), rid=STRANGER, td=1)
    cases = (("write missing every BAR (UR)", write_miss, True),
             ("read missing every BAR (UR)", read_miss, False),
             ("write from a requester not allowed (CA)", write_stranger, True))

    # Log each one alone
    for what, raw, aer_logged in cases:
        env.log.info("%s, DW0 %08x with a digest", what, raw.dws[0])
        await clear_logs(env, 0)
        await clear_aer(env, 0)
        env.a.inject(raw)
        await env.quiesce()
        first, last = await read_log_dw0(env, 0)
        env.check(first == raw.dws[0] and last == raw.dws[0], "%s: ERR_FIRST_HDR0 %08x and ERR_LAST_HDR0 %08x, "
                  "expected %08x" % (what, first, last, raw.dws[0]))
        if aer_logged:
            logged = await config_read(env, 0, HEADER_LOG)
            env.check(logged == raw.dws[0], "%s: AER header log DW0 %08x, expected %08x" % (
                what, logged, raw.dws[0]))
        await check_aer(env, aer, 0, what)
        await read_counters(env)

    # Forward a write with a digest and take it off side b
    env.b.egress_filter = lambda raw: raw.type == T.TYPE_MEM and raw.has_data
    forwarded = T.mem_write(BAR2_BASE[0] + 0x400, bytes(range(32)), rid=ALLOWED_RIDS[0], td=1)
    env.log.info("forwarded write, DW0 %08x with a digest", forwarded.dws[0])
    env.a.inject(forwarded)
    egress = await env.b.egress_taken.get()
    env.b.egress_filter = None
    env.log.info("left on b as %r, %d DWs", egress, len(egress.dws))
    env.check(not egress.dws[0] & DW0_TD, "forwarded write left with TD set: %08x" % egress.dws[0])
    env.check(len(egress.dws) == egress.hdr_dw + egress.length, "forwarded write left with %d DWs for a %d-DW header "
              "and %d DWs of data" % (len(egress.dws), egress.hdr_dw, egress.length))
    await finish(env)


@cocotb.test()
async def test_prefix_credits(dut):
    """TLPs led by prefix DWs are malformed and return the credits of the header after the prefixes."""
    env = Env(dut, watchdog=100000)
    await bring_up(env, mps=(2, 2))
    side = env.a
    write = T.mem_write(BAR2_BASE[0] + 0x100, bytes(range(40)), rid=ALLOWED_RIDS[0])
    read = T.mem_read(BAR2_BASE[0] + 0x200, 64, rid=ALLOWED_RIDS[0], tag=RAW_TAG)
    cases = (("End-End prefix, MWr of Length 10", (END_END_PREFIX,), write, (1, 3, 0, 0)),
             ("End-End prefix, MRd of 64 bytes", (END_END_PREFIX,), read, (0, 0, 1, 0)),
             ("Local prefix, MWr of Length 10", (LOCAL_PREFIX,), write, (1, 3, 0, 0)),
             ("Local and End-End prefixes, MWr of Length 10", (LOCAL_PREFIX, END_END_PREFIX), write, (1, 3, 0, 0)))

    # Send each alone and count its returns
    for what, prefixes, header, expect in cases:
        raw = PrefixedTlp(prefixes, T.RawTlp(header.dws))
        env.log.info("%s: %s", what, " ".join("%08x" % dw for dw in raw.dws[:5]))
        before = list(side.returned)
        side.inject(raw)
        await env.wait_for(lambda: raw.done_cycle is not None, 400, "the end of the prefixed TLP")
        await env.cycles(RETURN_CYCLES)
        returned = tuple(after - earlier for after, earlier in zip(side.returned, before))
        env.log.info("%s: returned %d PH %d PD %d NPH %d NPD", what, *returned)
        env.check(returned == expect, "%s: returned %d PH %d PD %d NPH %d NPD, expected %d PH %d PD %d NPH %d NPD" % (
            (what,) + returned + expect))
        await read_counters(env)
        await clear_logs(env, 0)

    # Check that ordinary traffic still flows
    for _ in range(8):
        side.inject(random_write(0))
    await finish(env)
