# Aborted reads while the requester's port is held

import random

import cocotb

from tb.bringup import finish, random_read, ALLOWED_RIDS
from tb.contain import Answers, UsableMonitor, check_completion_set, check_idle_occupancy, contain_setup, wait_answers
from tb.env import Env
from tb.peer import Responder
from tb.readmodel import CYCLES_PER_US

MPS = 256
MRRS = 128
TIMEOUT_US = 20
FIRST_TAG = 0x40
READS = 160
BURST_READS = 20
LONG_READS = 8
BURST_GAP_CYCLES = (400, 1200)
FAULT_RATE = 0.06
FAULTS = ("ca", "ur", "crs")
STALL_CYCLES = (1, 300)
STALL_GAP_CYCLES = (10, 150)


async def stall_requester(env, side, stop):
    """Hold the transmit port's ready low for up to 300 cycles at a time."""
    while not stop():
        await env.cycles(random.randint(*STALL_GAP_CYCLES))
        side.tx.stall_cycles = random.randint(*STALL_CYCLES)
        env.cover["requester port stalled"] += 1


@cocotb.test()
async def test_abort_under_backpressure(dut):
    """Reads aborted by error statuses while a holds ready low: one completion set each, every tag and credit back."""
    env = Env(dut, watchdog=400000)
    await contain_setup(env, mps=MPS, mrrs=MRRS, timeout_us=TIMEOUT_US, quarantine_us=TIMEOUT_US, mode=0)
    monitor = UsableMonitor(env)
    answers = Answers(env, env.a)

    def fault(raw):
        return random.choice(FAULTS) if random.random() < FAULT_RATE else None
    responder = Responder(env, env.b, delay=(20, 600), mps=MPS, fault=fault)
    done = []
    stalls = cocotb.start_soon(stall_requester(env, env.a, lambda: done))

    # Bursts of long reads that take every tag, with short reads behind them that take a freed tag at once
    reads = []
    for number in range(READS):
        rid = ALLOWED_RIDS[number % 3]
        place = number % BURST_READS
        size = random.choice((4096, 4096, 3456)) if place < LONG_READS else random.randint(1, MRRS)
        reads.append(env.a.inject(random_read(env, 0, rid, FIRST_TAG + number // 3, window=random.choice((2, 4)),
                                              size=size)))
        if place == BURST_READS - 1:
            await env.cycles(random.randint(*BURST_GAP_CYCLES))
    await wait_answers(env, answers, reads, 200000, "the answers of every read")
    done.append(True)
    await stalls
    env.a.tx.stall_cycles = 0
    env.log.info("peer answered %d completions, %d with a fault", responder.answered, len(responder.faults))
    env.check(any(fault in FAULTS for fault, _ in responder.faults), "no sub-request got an error status")

    # Give an owed record time to fall due, then check the answers and every tag
    await env.cycles((TIMEOUT_US + 4) * CYCLES_PER_US)
    await env.quiesce(max_cycles=40000)
    for raw in reads:
        check_completion_set(env, raw, answers.of(raw))
    await check_idle_occupancy(env)
    responder.stop()
    monitor.stop()
    await finish(env)
