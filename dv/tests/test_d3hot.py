# Peer function in D3hot

import cocotb

from tb import tlp as T
from tb.bringup import (attach_memory, bar0_read, bring_up, config_read, config_write, finish, random_write,
                        ALLOWED_RIDS, BAR2_BASE)
from tb.contain import Answers, UsableMonitor, check_completion_set, counter_raw, program_timeouts
from tb.env import Env
from tb.model import CAP_PM, EVT_PEER_DROP
from tb.msix import APB_BAR0, MSIX_PBA, enable_msix, expect_writes, ring, seen_writes

D3HOT = 3
D0 = 0
DOORBELL_BIT = 3
WRITES = 4
BRIDGE_STATUS = 0x000
PEER_USABLE = 1 << 1
PEER_LINK_UP = 1 << 2
READ_TAG = 0x40


async def set_power_state(env, index, state):
    env.log.info("host %s writes PowerState %d", "ab"[index], state)
    await config_write(env, index, CAP_PM + 4, state)
    await config_read(env, index, CAP_PM + 4)


async def peer_status(env, index):
    value = await bar0_read(env, index, BRIDGE_STATUS)
    env.log.info("BRIDGE_STATUS of %s reads %#x", "ab"[index], value)
    return value


@cocotb.test()
async def test_d3hot_peer(dut):
    """Writes, doorbells and reads toward a function in D3hot, and its return to D0."""
    env = Env(dut, watchdog=300000)
    attach_memory(env)
    await bring_up(env)
    for index in range(2):
        await enable_msix(env, index)
    await env.quiesce()
    monitor = UsableMonitor(env)
    answers = Answers(env, env.b)

    # Put function a in D3hot
    await set_power_state(env, 0, D3HOT)
    await env.quiesce()
    status = await peer_status(env, 1)
    env.check(status & (PEER_USABLE | PEER_LINK_UP) == PEER_LINK_UP,
              "BRIDGE_STATUS of b reads %#x with a in D3hot, expected link up and not usable" % status)
    to_a = seen_writes(env, 0)
    to_b = seen_writes(env, 1)
    drops = await counter_raw(env, 1, EVT_PEER_DROP)

    # Writes and a doorbell from b toward a
    env.log.info("host b sends %d writes toward a and rings doorbell bit %d", WRITES, DOORBELL_BIT)
    for _ in range(WRITES):
        env.b.inject(random_write(1, window=2, max_bytes=128))
    await ring(env, 1, 1 << DOORBELL_BIT)
    await expect_writes(env, 0, to_a, 0, "doorbell toward a in D3hot")
    pending, _ = await env.a.apb.read(APB_BAR0[0] + MSIX_PBA)
    env.check(pending == 1 << DOORBELL_BIT, "PBA of a reads %#x in D3hot, expected bit %d" % (pending, DOORBELL_BIT))
    dropped = await counter_raw(env, 1, EVT_PEER_DROP) - drops
    env.check(dropped == WRITES, "PEER_DROP of b rose by %d, expected %d" % (dropped, WRITES))

    # Reads toward a in both completion modes
    reads = []
    for mode in (0, 2):
        await program_timeouts(env, mode=mode)
        raw = env.b.inject(T.mem_read(BAR2_BASE[1] + 0x300 + 0x100 * len(reads), 64, rid=ALLOWED_RIDS[0],
                                      tag=READ_TAG + len(reads)))
        reads.append(raw)
        await env.quiesce()
        check_completion_set(env, raw, answers.of(raw), "read toward a in D3hot")
        status = T.parse(answers.of(raw)[0].dws)["status"] if answers.of(raw) else None
        env.check(status == (T.CPL_SC if mode else T.CPL_CA), "read toward a in D3hot, CPL_MODE %d, answered with "
                  "status %s" % (mode, status))

    # Back to D0: the pending vector to a, the peer-link vector to b
    await set_power_state(env, 0, D0)
    await expect_writes(env, 0, to_a, 1, "pending doorbell vector once a is in D0")
    await expect_writes(env, 1, to_b, 1, "peer-link vector once a is usable")
    status = await peer_status(env, 1)
    env.check(status & PEER_USABLE, "BRIDGE_STATUS of b reads %#x with a back in D0" % status)

    # Writes flow again
    for _ in range(WRITES):
        env.b.inject(random_write(1, window=2, max_bytes=128))
    await env.quiesce()
    monitor.stop()
    await finish(env)
