# Transmit framing across short link-downs

import random

import cocotb

from tb import tlp as T
from tb.bringup import (bar0_read, bar0_write, config_write, finish, set_device_control, ALLOWED_RIDS, BAR2_BASE,
                        DEVICE, XLAT2)
from tb.contain import Answers, completion_set_done, contain_setup, counter_raw
from tb.env import Env
from tb.model import EVT_PEER_DROP
from test_hot_reset_reads import hold_posted, release_posted

MPS = 512
MRRS = 512
WRITE_BYTES = 512
READ_BYTES = 512
WINDOW_SLOTS = (1 << 20) // WRITE_BYTES
WRITES = 3
READS = 3
PEER_READS = 2
# A 512-byte write with a 4-DW header spans five beats, a 256-byte completion piece three
TARGETS = {"completion": (T.TYPE_CPL, 64, 3), "write": (T.TYPE_MEM, WRITE_BYTES // 4, 5)}
DOWNS = (1, 2, 3, "pulse")
# The last ingress beat of a cut-through write is held this long, so its egress waits with valid low
CUT_HOLD_CYCLES = 40
READY_PROB = 0.75
TRIGGER_CYCLES = 6000
# After a hot reset pulse the link stays up this long before it is taken down for the relink
PULSE_WATCH_CYCLES = 32
SAMPLE_CYCLES = 6
FIRST_TAG = 0x40
LAST_TAG = 0x3FF
WIN_BAR2 = 0x2


class Cutter:
    """Stops a transmit port once a TLP of one kind has a given number of beats out, and keeps the link events."""

    def __init__(self, env):
        self.env = env
        self.plan = None
        self.fired = None
        self.low = ([], [])
        self.pulses = ([], [])
        self.down_starts = ([], [])
        env.hooks.append(self.tick)

    def arm(self, index, kind, beats, stall):
        self.plan = (index, kind, beats, stall, self.env.cycle)
        self.fired = None

    def tick(self, cycle):
        dut = self.env.dut
        for index, name in enumerate("ab"):
            down = bool(self.pulses[index]) and self.pulses[index][-1] == cycle - 1
            if not int(getattr(dut, "link_up_" + name).value):
                self.low[index].append(cycle)
                down = True
            if int(getattr(dut, "hot_reset_" + name).value):
                self.pulses[index].append(cycle)

            # Keep the writes that start while the side is down, before the bridge can see it
            sop = getattr(dut, "m_tx_%s_sop" % name).value.to_unsigned()
            if down and sop and int(getattr(dut, "m_tx_%s_valid" % name).value) and \
                    int(getattr(dut, "m_tx_%s_ready" % name).value):
                data = getattr(dut, "m_tx_%s_data" % name).value.to_unsigned()
                for half in range(2):
                    if (sop >> half) & 1 and matches((data >> (512 * half)) & 0xFFFFFFFF, "write"):
                        self.down_starts[index].append(cycle)
        if self.plan is None or self.fired is not None:
            return
        index, kind, beats, stall, since = self.plan
        side = (self.env.a, self.env.b)[index]
        framing = side.framing
        tlp = framing.open
        if tlp is None or tlp["link"] != framing.link or tlp["start"] < since or tlp["beats"] != beats:
            return
        if not matches(tlp["dw0"], kind):
            return

        # Hold ready low until the side is down, so the TLP stays open at this beat
        side.tx.stall_cycles = stall
        self.fired = cycle
        self.plan = None


def matches(dw0, kind):
    typ, length, _ = TARGETS[kind]
    return (dw0 >> 30) & 1 and (dw0 >> 24) & 0x1F == typ and dw0 & 0x3FF == length


class Stimulus:
    """Writes and reads of one trial, each in an address slot of its own."""

    def __init__(self, env):
        self.env = env
        self.slot = 0
        self.tags = {}

    def address(self, index):
        self.slot += 1
        return BAR2_BASE[index] + WRITE_BYTES * (self.slot % WINDOW_SLOTS)

    def write(self, index, tail_delay=0):
        data = bytes(random.getrandbits(8) for _ in range(WRITE_BYTES))
        raw = T.mem_write(self.address(index), data, rid=random.choice(ALLOWED_RIDS[:3]))
        raw.tail_delay = tail_delay
        return (self.env.a, self.env.b)[index].inject(raw)

    def read(self, index):
        rid = ALLOWED_RIDS[self.slot % 3]
        tag = self.tags.get((index, rid), FIRST_TAG)
        if tag > LAST_TAG:
            raise AssertionError("requester %04x of side %s ran out of tags" % (rid, "ab"[index]))
        self.tags[(index, rid)] = tag + 1
        raw = T.mem_read(self.address(index), READ_BYTES, rid=rid, tag=tag)
        return (self.env.a, self.env.b)[index].inject(raw)


async def reopen(env, index):
    """Enumerate the function again, set its enables and MPS, and open BAR2; the allow lists survive a down."""
    side = (env.a, env.b)[index]
    await side.rc.enumerate(timeout=20, timeout_unit="us")
    device = side.rc.find_device(DEVICE)
    env.check(device is not None, "%s: root complex did not find the function again" % side.name)
    await device.enable_device()
    await device.set_master()
    side.device = device
    await set_device_control(env, index, mps=MPS, mrrs=MRRS)
    await config_write(env, index, 0x18, BAR2_BASE[index] & 0xFFFFFFFF)
    await config_write(env, index, 0x1C, BAR2_BASE[index] >> 32)
    await bar0_write(env, index, 0x10, XLAT2[index] & 0xFFFFFFFF)
    await bar0_write(env, index, 0x14, XLAT2[index] >> 32)
    await bar0_write(env, index, 0x004, WIN_BAR2)
    value = await bar0_read(env, index, 0x004)
    env.check(value == WIN_BAR2, "side %s: WIN_CTRL reads %#x after the relink" % (side.name, value))


async def trial(env, cutter, stimulus, index, kind, down, beats, held):
    """Take side index down while a TLP of kind has beats beats out on its transmit port, then bring it back."""
    side = (env.a, env.b)[index]
    other = 1 - index
    down_name = "hot reset pulse" if down == "pulse" else "%d-cycle link-down" % down
    label = "%s of %s with %s %d beats out%s" % (down_name, side.name, kind, beats,
                                                 "" if kind != "write" else " (held)" if held else " (cut-through)")
    env.log.info("trial: %s", label)
    drops_before = await counter_raw(env, other, EVT_PEER_DROP)

    # Open a TLP on the wire of the side
    cutter.arm(index, kind, beats, 2 if down == "pulse" else 1)
    side.tx.ready_prob = READY_PROB
    if held:
        hold_posted(side)
    writes = []
    if kind == "write":
        writes = [stimulus.write(other, 0 if held else CUT_HOLD_CYCLES)]
        writes += [stimulus.write(other) for _ in range(WRITES - 1)]
    else:
        for _ in range(READS):
            stimulus.read(index)
        writes = [stimulus.write(other)]
    for _ in range(PEER_READS):
        stimulus.read(other)
    if held:
        await env.wait_for(lambda: all(raw.done_cycle is not None for raw in writes), TRIGGER_CYCLES,
                           "%s: the held writes taken on %s" % (label, "ab"[other]))
        release_posted(side)
    await env.wait_for(lambda: cutter.fired is not None, TRIGGER_CYCLES, "%s: the TLP to cut" % label)
    env.check(env.cycle == cutter.fired + 1, "%s: the down event is placed in cycle %d, the TLP was stopped in "
              "cycle %d" % (label, env.cycle, cutter.fired))
    delivered = sum(getattr(raw, "egress_first_beat", None) is not None for raw in writes)

    # Take the side down and bring its link back
    if down == "pulse":
        side.hot_reset()
        first_down = env.cycle + 2
        await env.cycles(PULSE_WATCH_CYCLES)
        side.link_down()
        await env.cycles(SAMPLE_CYCLES)
    else:
        side.link_down()
        first_down = env.cycle + 1
        await env.cycles(down)
    await side.link_up()
    side.tx.ready_prob = 1.0
    if down == "pulse":
        env.check(cutter.pulses[index][-1] == first_down - 1 and first_down not in cutter.low[index],
                  "%s: hot_reset pulse in cycle %d, planned %d" % (label, cutter.pulses[index][-1], first_down - 1))
    else:
        # The partner may take the link up later, once init_valid has risen again
        low = [cycle for cycle in cutter.low[index] if cycle >= first_down - 1]
        env.check(low[:down] == list(range(first_down, first_down + down)) and low == list(range(low[0], low[-1] + 1)),
                  "%s: link_up low in cycles %s, planned %d to at least %d" % (label, low, first_down,
                                                                             first_down + down - 1))

    # Check that the down cut the TLP where planned
    cut = ([item for item in side.framing.cut if item["down"] == first_down] + [None])[0]
    env.check(cut is not None and cut["beats"] == beats and matches(cut["dw0"], kind),
              "%s: the down in cycle %d cut %s, planned %s with %d beats out" % (label, first_down, cut, kind, beats))
    env.log.info("%s: down in cycle %d, %s started in cycle %d cut after %d beats", label, first_down, kind,
                 cut["start"], cut["beats"])

    # Bring the function back and let the rest drain
    await reopen(env, index)
    await env.quiesce(max_cycles=20000)

    # Count the discarded writes toward the side, less the one whose first beat had left
    drops = (await counter_raw(env, other, EVT_PEER_DROP) - drops_before) & 0xFFFFFFFF
    want = len(writes) - delivered - (kind == "write")
    # The specification leaves open how a write is counted whose first beat is taken while the side is down
    leaving = sum(cycle >= first_down for cycle in cutter.down_starts[index])
    env.log.info("%s: %d of %d writes delivered before the down, %d started while down, PEER_DROP of %s rose by "
                 "%d", label, delivered, len(writes), leaving, "ab"[other], drops)
    env.check(want - leaving <= drops <= want, "%s: PEER_DROP of %s rose by %d, expected %d less up to %d (%d "
              "writes, %d delivered before the down%s, %d started while down)" % (
                  label, "ab"[other], drops, want, leaving, len(writes), delivered,
                  ", one cut on the wire" if kind == "write" else "", leaving))


async def traffic(env, stimulus, answers, rounds):
    """Writes and reads both ways, each of which must be delivered or answered with data."""
    writes, reads = [], []
    for _ in range(rounds):
        for index in range(2):
            writes.append(stimulus.write(index))
            reads.append((index, stimulus.read(index)))
    await env.quiesce(max_cycles=20000)
    for raw in writes:
        env.check(getattr(raw, "egress_first_beat", None) is not None, "%r was not delivered after the relink" % raw)
    for index, raw in reads:
        seen = answers[index].of(raw)
        env.check(completion_set_done(raw, seen) and all(T.parse(cpl.dws)["status"] == T.CPL_SC for cpl in seen),
                  "%r was not answered with its data after the relink (%d completions)" % (raw, len(seen)))


async def sweep(dut, plan):
    """Run one trial per (side, kind, down, beats, held) of plan, with traffic after each."""
    env = Env(dut, watchdog=3000000)
    await contain_setup(env, mps=MPS, mrrs=MRRS)
    cutter = Cutter(env)
    stimulus = Stimulus(env)
    answers = (Answers(env, env.a), Answers(env, env.b))
    await traffic(env, stimulus, answers, 2)
    for number, (index, kind, down, beats, held) in enumerate(plan, 1):
        env.log.info("trial %d of %d", number, len(plan))
        await trial(env, cutter, stimulus, index, kind, down, beats, held)
        await traffic(env, stimulus, answers, 1)
    await traffic(env, stimulus, answers, 4)
    env.log.info("%d trials, TLPs cut by a down on a %d, on b %d", len(plan), len(env.a.framing.cut),
                 len(env.b.framing.cut))
    await finish(env)


def every_offset(swapped=False):
    """Every down at every beat offset of both kinds on both sides. Writes are cut through or held in a
    checkerboard over down and offset, and swapped takes only the writes with the other choice."""
    plan = []
    for index in range(2):
        for kind, (_, _, span) in TARGETS.items():
            if swapped and kind != "write":
                continue
            for number, down in enumerate(DOWNS):
                for beats in range(1, span):
                    held = kind == "write" and (number + beats) % 2 == int(swapped)
                    plan.append((index, kind, down, beats, held))
    return plan


@cocotb.test()
async def test_tx_framing(dut):
    """Downs of one to three cycles and a hot reset pulse at every beat of an open write or completion, a and b."""
    await sweep(dut, every_offset())


@cocotb.test()
async def test_tx_framing_swapped(dut):
    """The write trials again with the other choice of cut-through or held credits."""
    await sweep(dut, every_offset(swapped=True))
