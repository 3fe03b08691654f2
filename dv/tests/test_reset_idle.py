# Transmit streams across rst_n

import itertools
import random

import cocotb

from tb import tlp as T
from tb.bringup import attach_memory, bring_up, finish, random_write, ALLOWED_RIDS, BAR2_BASE, BAR4_BASE, XLAT2, XLAT4
from tb.env import Env
from tb.peer import Responder
from tb.stream import HALF_DW, ReadyPattern
from test_reset_traffic import (fresh_traffic, kept_sides, recover, reset_now, wait_trigger, RawReads, ResetPorts,
                                PEER_MPS)

MPS_BYTES = 512
HELD_TAKEN = (1, 2, 3)
HELD_STALL = (1, 2, 3)
HELD_RESET = (1, 2, 3, 4)
HELD_TRIALS = 12
RANDOM_TRIALS = 16
RANDOM_RESET = (1, 8)
TRIGGER_CYCLES = 4000


class TransmitWatch:
    """Both transmit handshakes, in the last cycle before rst_n falls and in every cycle with rst_n low."""

    def __init__(self, env):
        self.env = env
        self.last = {"a": (0, 0), "b": (0, 0)}
        self.armed = False
        self.owed = []
        self.cycles = 0
        self.ready_high = {"a": 0, "b": 0}
        self.taken = []
        env.hooks.append(self.tick)

    def arm(self):
        """Start counting at the rst_n that the caller takes low in this cycle."""
        self.armed = True
        self.owed = [name for name, (valid, ready) in self.last.items() if valid and not ready]
        self.cycles = 0
        self.ready_high = {"a": 0, "b": 0}
        self.taken = []

    def tick(self, cycle):
        if int(self.env.dut.rst_n.value):
            for side in (self.env.a, self.env.b):
                self.last[side.name] = (int(side.tx_sig["valid"].value), int(side.tx_sig["ready"].value))
            return
        if not self.armed:
            return
        self.cycles += 1
        for side in (self.env.a, self.env.b):
            signals = side.tx_sig
            ready = int(signals["ready"].value)
            self.ready_high[side.name] += ready
            if ready and int(signals["valid"].value):
                self.taken.append("m_tx_%s in cycle %d of reset (sop %d, eop %d)" % (
                    side.name, self.cycles, signals["sop"].value.to_unsigned(), signals["eop"].value.to_unsigned()))

    def check(self, what):
        self.armed = False
        self.env.log.info("%s: %d cycles with rst_n low, ready high on a %d and b %d of them, beat owed on %s", what,
                          self.cycles, self.ready_high["a"], self.ready_high["b"], ", ".join(self.owed) or "neither")
        self.env.check(not self.taken, "%s: beat taken while rst_n was low on %s" % (what, "; ".join(self.taken)))


class HeldReady:
    """Ready of one transmit port: high until taken beats have gone, then low until the test releases it.

    low holds m_tx_x_valid of each cycle with ready low.
    """

    def __init__(self, env, side, taken):
        self.env = env
        self.side = side
        self.taken = taken
        self.beats = 0
        self.low = []
        self.released = False
        env.hooks.append(self.tick)

    def __call__(self):
        return 1 if self.released or self.beats < self.taken else 0

    def tick(self, cycle):
        if self.released or not int(self.env.dut.rst_n.value):
            return
        valid = int(self.side.tx_sig["valid"].value)
        if int(self.side.tx_sig["ready"].value):
            self.beats += valid
        else:
            self.low.append(valid)

    def release(self):
        self.released = True
        self.side.tx_sig["ready"].value = 1
        self.env.hooks.remove(self.tick)


def egress_beats(address, size):
    """Beats of a write at address on a transmit stream, for a start in half 0."""
    header = 4 if address >= 1 << 32 else 3
    dws = header + ((address & 3) + size + 3) // 4
    halves = -(-dws // HALF_DW)
    return (halves + 1) // 2


def held_write(beats):
    """A write from host A through a direct window that leaves on m_tx_b in the given number of beats."""
    while True:
        window = random.choice((2, 4))
        size = random.randint(384, MPS_BYTES)
        # Keep inside one MPS-aligned block, so that the write leaves as one TLP
        start = random.randrange(1 << 11) * MPS_BYTES + random.randrange(MPS_BYTES - size + 1)
        translated = (XLAT2[0] if window == 2 else XLAT4[0]) + start
        if egress_beats(translated, size) == beats:
            break
    address = (BAR2_BASE[0] if window == 2 else BAR4_BASE[0]) + start
    raw = T.mem_write(address, random.randbytes(size), rid=random.choice(ALLOWED_RIDS), tc=random.randint(0, 7))
    return raw, window, size


def held_cases():
    """Each pair of taken beats and stall cycles, three of them twice, and each reset length three times."""
    pairs = list(itertools.product(HELD_TAKEN, HELD_STALL))
    pairs += random.sample(pairs, HELD_TRIALS - len(pairs))
    random.shuffle(pairs)
    lengths = list(HELD_RESET) * (HELD_TRIALS // len(HELD_RESET))
    random.shuffle(lengths)
    return [(taken, stall, cycles, 4 + number % 2) for number, ((taken, stall), cycles) in
            enumerate(zip(pairs, lengths))]


def check_mps(env, what):
    for index in range(2):
        mps = env.model.function[index].mps_bytes()
        env.check(mps == MPS_BYTES, "%s: Max Payload Size of side %s is %d bytes, the test needs %d" % (
            what, "ab"[index], mps, MPS_BYTES))


async def held_trial(env, ports, watch, number, taken, stall, cycles, beats):
    """Stall the write on m_tx_b after taken beats, then take rst_n low with ready high again."""
    kept = kept_sides(number)
    what = "trial %d (%d of %d beats taken, %d-cycle stall, %d-cycle rst_n)" % (number, taken, beats, stall, cycles)
    check_mps(env, what)
    raw, window, size = held_write(beats)
    env.log.info("%s: %d-byte write through BAR%d, links kept up: %s", what, size, window, ", ".join(kept) or "none")

    # Take the first beats, then hold ready low on the next one
    held = HeldReady(env, env.b, taken)
    env.b.tx.pattern = held
    env.a.inject(raw)
    met = await wait_trigger(env, lambda: len(held.low) >= stall, TRIGGER_CYCLES, what)
    env.check(met, "%s: m_tx_b never took %d beats of the write (%d taken)" % (what, taken, held.beats))
    env.check(all(held.low), "%s: m_tx_b_valid fell while ready was low after %d beats, valid per stalled cycle %s" % (
        what, taken, held.low))
    env.check(env.b.tx.current is not None, "%s: the write had ended on m_tx_b before rst_n" % what)

    # Raise ready in the cycle rst_n falls
    held.release()
    watch.arm()
    release, first = await reset_now(env, ports, cycles, kept)
    env.b.tx.pattern = None
    env.check(watch.ready_high["b"] == watch.cycles, "%s: m_tx_b_ready was high in only %d of %d cycles with rst_n "
              "low" % (what, watch.ready_high["b"], watch.cycles))
    watch.check(what)
    env.cover["rst_n after %d beats taken" % taken] += 1

    # Bring both sides up and check fresh traffic
    await recover(env, ports, release, first, kept, what)
    await fresh_traffic(env)


@cocotb.test()
async def test_reset_idle_backpressure(dut):
    """A write held on m_tx_b after one to three beats, then rst_n for 1 to 4 cycles with ready high again."""
    env = Env(dut, watchdog=250000)
    await bring_up(env, mps=(2, 2))
    ports = ResetPorts(env, strict=True)
    watch = TransmitWatch(env)
    await env.quiesce()
    for number, (taken, stall, cycles, beats) in enumerate(held_cases(), 1):
        await held_trial(env, ports, watch, number, taken, stall, cycles, beats)
    await finish(env)


# Random traffic with random ready patterns

class Traffic:
    """Writes both ways and reads through the direct windows, which the completer behind the other side answers."""

    def __init__(self, env):
        self.env = env
        self.reads = RawReads()

    def burst(self):
        for _ in range(random.randint(8, 16)):
            for index in range(2):
                side = (self.env.a, self.env.b)[index]
                side.inject(random_write(index, max_bytes=self.env.model.function[index].mps_bytes()))
                if random.random() < 0.5:
                    side.inject(self.reads.next(index))


def set_patterns(env):
    kinds = []
    for side in (env.a, env.b):
        kind = random.choice(ReadyPattern.KINDS)
        side.tx.pattern = ReadyPattern(kind, stall=(4, 24), probability=random.choice((0.3, 0.5, 0.8)))
        kinds.append(kind)
    return kinds


async def random_trial(env, ports, watch, traffic, peers, number):
    """rst_n after a beat was offered on one transmit stream, with traffic both ways under random ready."""
    name = "ab"[number % 2]
    kept = random.choice([kept_sides(kind) for kind in range(4)])
    cycles = random.randint(*RANDOM_RESET)
    stalled = number % 3 != 0
    delay = 0 if stalled else random.choice((0, 1, 2, 3))
    what = "trial %d (%d-cycle rst_n %s a beat %s on m_tx_%s)" % (
        number, cycles, "%d cycles after" % (delay + 1) if delay else "in the cycle after",
        "stalled" if stalled else "offered", name)
    kinds = set_patterns(env)
    env.log.info("%s: ready patterns a %s, b %s, links kept up: %s", what, kinds[0], kinds[1],
                 ", ".join(kept) or "none")
    traffic.burst()

    # Wait for the offer, then count the delay
    def offered():
        valid, ready = watch.last[name]
        return valid and not (stalled and ready)
    await env.cycles(random.randint(0, 60))
    met = await wait_trigger(env, offered, TRIGGER_CYCLES, what)
    env.check(met, "%s: no beat %s on m_tx_%s within %d cycles" % (what, "stalled" if stalled else "offered", name,
                                                                    TRIGGER_CYCLES))
    await env.cycles(delay)

    # Hold rst_n low and check every cycle of it
    watch.arm()
    for item in watch.owed:
        env.cover["rst_n with a beat owed on m_tx_%s" % item] += 1
    release, first = await reset_now(env, ports, cycles, kept, peers)
    for side in (env.a, env.b):
        side.tx.pattern = None
    watch.check(what)

    # Bring both sides up and check fresh traffic with reads
    await recover(env, ports, release, first, kept, what)
    await fresh_traffic(env, reads=traffic.reads)


@cocotb.test()
async def test_reset_idle_random(dut):
    """Random traffic and ready patterns, rst_n for 1 to 8 cycles after a beat was offered on either side."""
    env = Env(dut, watchdog=400000)
    attach_memory(env)
    await bring_up(env, mps=(2, 2))
    ports = ResetPorts(env, strict=True)
    watch = TransmitWatch(env)
    peers = [Responder(env, env.a, delay=(0, 40), mps=PEER_MPS), Responder(env, env.b, delay=(0, 40), mps=PEER_MPS)]
    traffic = Traffic(env)
    await env.quiesce()
    for number in range(1, RANDOM_TRIALS + 1):
        await random_trial(env, ports, watch, traffic, peers, number)
    await finish(env)
