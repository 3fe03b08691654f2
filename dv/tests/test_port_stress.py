# Handshake stress at the bridge ports

import random

import cocotb

from tb import tlp as T
from tb.bringup import (attach_memory, bar0_read, bring_up, config_read, finish, random_read, random_write,
                        ALLOWED_RIDS, BAR2_BASE)
from tb.contain import (Answers, UsableMonitor, check_completion_set, check_idle_occupancy, completion_set_done,
                        counter_raw, relink, take_down)
from tb.env import Env
from tb.model import CAP_EXP, EVT_TX_NULLIFIED, PH_MAX
from tb.msix import enable_msix, host_read, host_write, DB_PEER_SET, SPAD
from tb.stream import ReadyPattern, HDR_MOD, DATA_MOD

REQUESTERS = ALLOWED_RIDS[:3]
HOST_RID = 0x0000
FIRST_TAG = 0x40
MSIX_VECTORS = range(4)
PATTERNS = ReadyPattern.KINDS
# Requester MPS of side a and side b, so writes from a split toward b and writes from b cut through toward a
MPS_CODES = (2, 1)
CONFIG_OFFSETS = (0x00, 0x08, 0x10, 0x2C, 0x40, 0x50, CAP_EXP, CAP_EXP + 0x08)
BAR0_OFFSETS = (0x004, 0x010, 0x014, 0x600, SPAD, SPAD + 4, SPAD + 0x3C)
FLUSH_CYCLES = 2048
# Transmit ready is held low for this long at most while a side goes down in the stall
DOWN_STALL_CYCLES = 400
CUT_THROUGH_BYTES = 256
CUT_THROUGH_TAIL_CYCLES = 80
CREDIT_CHECK_CYCLES = 3000


class Tags:
    """Requester tags for raw requests, never reused within a test."""

    def __init__(self):
        self.next = {}

    def take(self, index, rid):
        tag = self.next.get((index, rid), FIRST_TAG)
        if tag > 0x3FF:
            raise AssertionError("requester %04x of side %d ran out of tags" % (rid, index))
        self.next[(index, rid)] = tag + 1
        return tag


class Mix:
    """Mixed raw traffic from both hosts: writes, reads through the windows, BAR0 reads and doorbells."""

    def __init__(self, env, cut_through_share=0.3):
        self.env = env
        self.tags = Tags()
        self.cut_through_share = cut_through_share
        self.reads = []
        self.local = []

    def write(self, index):
        mps = self.env.model.function[index].host_mps_bytes()
        raw = random_write(index, max_bytes=mps, rids=REQUESTERS, size=random.choice(
            (random.randint(1, 16), random.randint(1, mps), mps, 64)))
        if random.random() < self.cut_through_share:
            raw.tail_delay = random.randint(4, 80)
        return raw

    def read(self, index):
        rid = random.choice(REQUESTERS)
        raw = random_read(self.env, index, rid, self.tags.take(index, rid), window=random.choice((2, 4)),
                          max_bytes=1024)
        raw.side = index
        self.reads.append(raw)
        return raw

    def bar0(self, index):
        raw = host_read(self.env, index, random.choice(BAR0_OFFSETS), 4, self.tags.take(index, HOST_RID))
        raw.side = index
        self.local.append(raw)
        return raw

    def burst(self, count, sides=(0, 1)):
        env = self.env
        for _ in range(count):
            for index in sides:
                side = (env.a, env.b)[index]
                if not side.link or side.down_noted:
                    continue
                kind = random.random()
                if kind < 0.45:
                    side.inject(self.write(index))
                elif kind < 0.8:
                    side.inject(self.read(index))
                elif kind < 0.95:
                    side.inject(self.bar0(index))
                else:
                    side.inject(host_write(env, index, DB_PEER_SET, 1 << random.choice(MSIX_VECTORS)))


def cut_through_write(index):
    """A write that leaves as one TLP on either side, with its last ingress beat held back."""
    address = BAR2_BASE[index] + CUT_THROUGH_BYTES * random.randrange(0x1000)
    raw = T.mem_write(address, random.randbytes(CUT_THROUGH_BYTES), rid=random.choice(REQUESTERS))
    raw.tail_delay = CUT_THROUGH_TAIL_CYCLES
    return raw


def host_room(side):
    """Whether the root complex may send a read now. Raw requests spend credits that its own flow control does
    not see, so it waits until none is queued and the partner still holds two NPH credits."""
    rx = side.rx
    queued = sum(1 for raw in rx.queue if raw.fc_class() == T.NP)
    return not queued and (rx.limit[2] - rx.consumed[2]) % HDR_MOD >= 2


async def host_requests(env, count):
    """Configuration and BAR0 reads of both root complexes, through their own flow control."""
    for _ in range(count):
        index = random.randrange(2)
        side = (env.a, env.b)[index]
        if not side.link or side.down_noted or side.rc is None:
            await env.cycles(20)
            continue
        await env.wait_for(lambda: host_room(side), 40000, "room for a root complex read on side %s" % side.name)
        if random.random() < 0.5:
            await config_read(env, index, random.choice(CONFIG_OFFSETS))
        else:
            await bar0_read(env, index, random.choice(BAR0_OFFSETS))
        env.cover["host configuration or BAR0 read"] += 1


async def stress_setup(env, msix=True):
    """Both sides up with the direct windows open, MSI-X vectors 0 to 3 enabled and the port checks on."""
    for side in (env.a, env.b):
        side.watch_ports()
    attach_memory(env)
    env.a.cpl_delay = (0, 120)
    env.b.cpl_delay = (0, 120)
    env.a.cpl_split_rcb = 64
    env.b.cpl_split_rcb = 128
    await bring_up(env, mps=MPS_CODES)
    if msix:
        for index in range(2):
            await enable_msix(env, index, vectors=MSIX_VECTORS)
    await env.quiesce()


async def check_transmit_credits(env, mix, writes=6, reads=3):
    """Grant each transmit side exactly the credits of a few writes and reads toward it. They can all leave only
    if the bridge charged exactly what it sent before, so a credit lost or charged twice stops them."""
    for index in range(2):
        egress = (env.a, env.b)[index]
        ingress = (env.a, env.b)[1 - index]
        tx = egress.tx
        stimulus = []
        for number in range(writes):
            address = BAR2_BASE[1 - index] + 0x1000 * random.randrange(256) + 0x40 * number
            stimulus.append(T.mem_write(address, random.randbytes(64), rid=random.choice(REQUESTERS)))
        for number in range(reads):
            rid = random.choice(REQUESTERS)
            address = BAR2_BASE[1 - index] + 0x1000 * random.randrange(256) + 0x80 * number
            read = T.mem_read(address, 64, rid=rid, tag=mix.tags.take(1 - index, rid))
            read.side = 1 - index
            mix.reads.append(read)
            stimulus.append(read)

        # Starve PH, PD and NPH and leave exactly the room of the stimulus
        need = (writes, 4 * writes, reads)
        for kind in range(3):
            tx.mode[kind] = "starve"
            tx.release(kind)
        start = list(tx.consumed[:3])
        for kind in range(3):
            tx.limit[kind] = (tx.consumed[kind] + need[kind]) % (HDR_MOD if kind % 2 == 0 else DATA_MOD)
        env.log.info("side %s: transmit limits set to exactly %d PH, %d PD and %d NPH beyond what was sent",
                     egress.name, *need)
        for raw in stimulus:
            ingress.inject(raw)

        # Wait for the stimulus to leave, then compare what was spent with the room given
        def spent():
            return [(tx.consumed[kind] - start[kind]) % (HDR_MOD if kind % 2 == 0 else DATA_MOD) for kind in range(3)]
        for _ in range(CREDIT_CHECK_CYCLES):
            if spent() == list(need):
                break
            await env.next_cycle()
        env.check(spent() == list(need), "side %s: only %s PH, PD and NPH were spent within %d cycles against exact "
                  "limits of %s" % (egress.name, spent(), CREDIT_CHECK_CYCLES, list(need)))
        for kind in range(3):
            tx.mode[kind] = "free"
            tx.release(kind)
        await env.quiesce(max_cycles=20000)
        env.cover["transmit credits checked exact"] += 1


def check_reads(env, mix, answers, downs=()):
    """Every read ends in one completion set, unless its own side went down before the set ended."""
    checked = 0
    for raw in mix.reads + mix.local:
        if raw.done_cycle is None:
            continue
        seen = answers[raw.side].of(raw)
        cut = [cycle for side, cycle in downs if side == raw.side and cycle >= raw.done_cycle]
        if cut:
            before = [cpl for cpl in seen if cpl.first_beat_cycle < cut[0]]
            if not completion_set_done(raw, before):
                late = [cpl for cpl in seen if cpl.first_beat_cycle >= cut[0]]
                env.check(not late, "%r got %d completions after its own side went down" % (raw, len(late)))
                continue
        check_completion_set(env, raw, seen)
        checked += 1
    return checked


def port_counts(env):
    parts = []
    for side in (env.a, env.b):
        counts = side.handshake.counts
        text = "%s: %d beats, %d stalled cycles, %d gap cycles, %d withdrawn at a down, %d returns checked" % (
            side.name, counts["beats taken"], counts["stalled cycles checked"], counts["gap cycles inside a TLP"],
            counts["beats withdrawn at a down"], side.credit_watch.checked)
        moved = counts["bits outside the TLPs changed while stalled"]
        if moved:
            text += ", %d stalled cycles with bits outside the TLPs moved" % moved
        if side.credit_watch.down_returns:
            text += ", %d cycles with a credit return while the link is down (cycle, cycles after the down " \
                "request, PH PD NPH NPD) %s" % (side.credit_watch.down_returns, side.credit_watch.down_trace[:4])
        parts.append(text)
    return "; ".join(parts)


def require(env, value, minimum, what):
    env.log.info("%s: %d (at least %d required)", what, value, minimum)
    env.check(value >= minimum, "only %d %s, at least %d required" % (value, what, minimum))


async def pattern_rounds(env, mix, patterns, count, hosts):
    """Run mixed traffic under each ready pattern on both transmit ports in turn."""
    for kind in patterns:
        env.log.info("ready pattern %s on both transmit ports", kind)
        before = sum(env.scoreboard.matched)
        for side in (env.a, env.b):
            side.tx.pattern = ReadyPattern(kind)
            side.rx.beat_gap = random.choice((0, 0, 1, 3))
        host = cocotb.start_soon(host_requests(env, hosts))
        mix.burst(count)
        await host
        await env.quiesce(max_cycles=60000)

        # Send one cut-through write each way on empty queues, so its egress waits for the held tail
        env.a.inject(cut_through_write(0))
        env.b.inject(cut_through_write(1))
        await env.quiesce(max_cycles=20000)
        patterns_seen = [side.tx.pattern for side in (env.a, env.b)]
        env.log.info("pattern %s done: %d TLPs matched, ready high %s; %s", kind,
                     sum(env.scoreboard.matched) - before,
                     ", ".join("%d of %d cycles" % (item.high, item.cycles) for item in patterns_seen),
                     port_counts(env))
        for side in (env.a, env.b):
            side.tx.pattern = None
            side.rx.beat_gap = 0


# Ready patterns under mixed traffic

async def ready_patterns(env, patterns, count, hosts):
    await stress_setup(env)
    answers = (Answers(env, env.a), Answers(env, env.b))
    usable = UsableMonitor(env)
    mix = Mix(env)
    matched = sum(env.scoreboard.matched)
    msix = sum(len(seen) for seen in env.scoreboard.msix_seen)
    await pattern_rounds(env, mix, patterns, count, hosts)
    await check_transmit_credits(env, mix)

    # Check every answer and the port counts, then the counters and credits
    checked = check_reads(env, mix, answers)
    require(env, checked, len(patterns) * count // 2, "reads and BAR0 reads with a whole completion set")
    require(env, sum(env.scoreboard.matched) - matched, len(patterns) * count, "egress TLPs matched by the model")
    require(env, sum(len(seen) for seen in env.scoreboard.msix_seen) - msix, 1, "MSI-X writes from doorbells")
    for side in (env.a, env.b):
        counts = side.handshake.counts
        require(env, counts["stalled cycles checked"], 100, "stalled cycles checked on m_tx_%s" % side.name)
        require(env, side.credit_watch.checked, 10, "credit returns checked on side %s" % side.name)
    for side in (env.a, env.b):
        require(env, side.handshake.counts["gap cycles inside a TLP"], len(patterns),
                "gap cycles inside cut-through writes on m_tx_%s" % side.name)
    await check_idle_occupancy(env)
    usable.stop()
    await finish(env)
    env.log.info("ports: %s", port_counts(env))


@cocotb.test()
async def test_port_ready_patterns(dut):
    """Every ready pattern on both transmit ports with writes, reads, local reads and doorbells both ways."""
    env = Env(dut, watchdog=400000)
    await ready_patterns(env, PATTERNS, 36, 6)


@cocotb.test()
async def test_port_ready_patterns_long(dut):
    """The ready patterns with four times the traffic each, in a random order."""
    env = Env(dut, watchdog=1500000)
    patterns = list(PATTERNS) * 2
    random.shuffle(patterns)
    await ready_patterns(env, patterns, 60, 10)


# Downs while the transmit port is stalled

class HeldBeat:
    """Holds ready low once the port offers a beat of the given classes without ready, so it stays in the
    bridge's transmit stage."""

    def __init__(self, env, side, kinds, inside):
        self.env = env
        self.side = side
        self.kinds = kinds
        self.inside = inside
        self.dw0 = None
        env.hooks.append(self)

    def __call__(self, cycle):
        signals = self.side.tx_sig
        if self.dw0 is not None or not int(signals["valid"].value) or int(signals["ready"].value):
            return
        opened = self.side.handshake.open
        sop = signals["sop"].value.to_unsigned()
        if opened is not None:
            dw0 = opened["dw0"]
        elif sop and not self.inside:
            half = 0 if sop & 1 else 1
            dw0 = (signals["data"].value.to_unsigned() >> (512 * half)) & 0xFFFFFFFF
        else:
            return
        if T.fc_class(dw0) not in self.kinds:
            return
        self.side.tx.stall_cycles = DOWN_STALL_CYCLES
        self.dw0 = dw0
        self.open = opened is not None
        self.env.hooks.remove(self)


async def stall_hold(env, side, stop):
    """Stall the port in random runs while traffic flows, so that beats sit in its transmit stage."""
    while not stop():
        await env.cycles(random.randint(5, 60))
        if not side.tx.stall_cycles:
            side.tx.stall_cycles = random.randint(10, 80)


async def down_in_stall(env, mix, downs, index, hot, kinds, inside, what):
    """Take a side down while its transmit port holds a beat of the given classes, then bring it back."""
    side = (env.a, env.b)[index]
    stop = []
    staller = cocotb.start_soon(stall_hold(env, side, lambda: stop))
    held = HeldBeat(env, side, kinds, inside)
    for _ in range(20):
        mix.burst(random.randint(10, 20))
        await env.wait_for(lambda: held.dw0 is not None or all(s.rx.idle() for s in (env.a, env.b)), 20000,
                           "the stimulus to be sent")
        if held.dw0 is not None:
            break
    env.check(held.dw0 is not None, "%s: m_tx_%s never held a beat of the wanted kind" % (what, side.name))
    dw0 = held.dw0
    stop.append(True)
    await staller
    await env.cycles(random.randint(0, 12))
    env.log.info("%s: side %s goes down (%s) with TLP %08x held on its transmit port", what, side.name,
                 "hot reset" if hot else "link-down", dw0)
    env.cover["down with a held %s beat" % ("write" if T.fc_class(dw0) == T.P else "completion"
                                            if T.fc_class(dw0) == T.CPL else "read")] += 1
    down = await take_down(env, index, hot)
    downs.append((index, down + 1 if hot else down))
    side.tx.stall_cycles = 0
    cut = 1 if T.fc_class(dw0) == T.P else 0
    await env.cycles(random.randint(20, 200))
    mix.burst(random.randint(5, 15), sides=(1 - index,))
    await env.cycles(FLUSH_CYCLES)
    await relink(env, index, mps=(512, 256)[index])
    await env.quiesce(max_cycles=40000)
    return cut


# Peer down with writes and sub-requests held toward it, requester down with completions held toward it
DOWN_CASES = ((1, False, (T.P,), True, "peer down, write held inside its TLP"),
              (1, True, (T.NP, T.CPL), False, "peer hot reset, read or completion held"),
              (0, False, (T.CPL,), True, "requester down, completion held inside its TLP"),
              (0, True, (T.P,), True, "requester hot reset, write held inside its TLP"))


async def downs_in_stall(env, cases):
    await stress_setup(env)
    answers = (Answers(env, env.a), Answers(env, env.b))
    usable = UsableMonitor(env)
    mix = Mix(env, cut_through_share=0.5)
    # Keep ready low while a side is down, so a beat offered in its first down cycle is not counted as sent
    for side in (env.a, env.b):
        side.down_ready = 0
    downs = []
    cut_off = [0, 0]
    withdrawn = 0
    for number, (index, hot, kinds, inside, what) in enumerate(cases):
        env.log.info("case %d: %s", number + 1, what)
        before = (env.a.handshake.counts["beats withdrawn at a down"] +
                  env.b.handshake.counts["beats withdrawn at a down"])
        cut_off[1 - index] += await down_in_stall(env, mix, downs, index, hot, kinds, inside, what)
        withdrawn += (env.a.handshake.counts["beats withdrawn at a down"] +
                      env.b.handshake.counts["beats withdrawn at a down"]) - before

    # Final traffic on the new links, then the answers, counters and credits
    mix.burst(30)
    await env.quiesce(max_cycles=40000)
    await check_transmit_credits(env, mix)
    checked = check_reads(env, mix, answers, downs)
    require(env, checked, 10 * len(cases), "reads with a whole completion set")
    require(env, withdrawn, len(cases), "beats withdrawn by a down")
    await check_idle_occupancy(env)
    for index in range(2):
        seen = await counter_raw(env, index, EVT_TX_NULLIFIED)
        predicted = env.model.counters[index][EVT_TX_NULLIFIED]
        env.log.info("side %s: TX_NULLIFIED %d, %d predicted and %d writes cut off by a down", "ab"[index], seen,
                     predicted, cut_off[index])
        if predicted < seen <= predicted + cut_off[index]:
            env.model.counters[index][EVT_TX_NULLIFIED] = seen
    usable.stop()
    await finish(env)
    env.log.info("ports: %s", port_counts(env))


@cocotb.test()
async def test_port_down_in_stall(dut):
    """Link-downs and hot resets of the peer and of the requester while beats are held in the transmit stage."""
    env = Env(dut, watchdog=600000)
    await downs_in_stall(env, DOWN_CASES)


@cocotb.test()
async def test_port_down_in_stall_long(dut):
    """Sixteen downs of a random side and kind, each while a random class of beat is held."""
    env = Env(dut, watchdog=2000000)
    cases = []
    for _ in range(16):
        index, hot = random.randrange(2), random.random() < 0.5
        kinds = random.choice(((T.P,), (T.NP,), (T.CPL,), (T.P, T.CPL)))
        inside = T.NP not in kinds and random.random() < 0.6
        cases.append((index, hot, kinds, inside, "side %s %s, %s held%s" % (
            "ab"[index], "hot reset" if hot else "down", "/".join(("write", "read", "completion")[kind]
                                                                for kind in kinds),
            " inside its TLP" if inside else "")))
    await downs_in_stall(env, cases)


# Receive side under hold

class StallCount:
    """Cycles in which a receive beat is offered and the bridge holds ready low, and two-start beats among them."""

    def __init__(self, side):
        self.side = side
        self.cycles = 0
        self.two_starts = 0

    def __call__(self, cycle):
        signals = self.side.rx_sig
        if int(signals["valid"].value) and not int(signals["ready"].value):
            self.cycles += 1
            if signals["sop"].value.to_unsigned() == 3:
                self.two_starts += 1


def hold_posted(side):
    """Freeze the side's posted header limit, so every write toward it waits in the bridge."""
    side.tx.mode[0] = "starve"
    side.tx.release(0)
    side.tx.limit[0] = side.tx.consumed[0]


def release_posted(side):
    side.tx.limit[0] = (side.tx.consumed[0] + side.tx_fc_init[0]) % HDR_MOD
    side.tx.mode[0] = "free"


def small_write(index, nullify=False):
    raw = random_write(index, size=random.randint(1, 48), max_bytes=64, rids=REQUESTERS)
    raw.nullify = nullify
    return raw


async def local_flood(env, mix, index, count):
    """Back-to-back one-DW BAR0 reads, two to a beat, faster than the register arbiter serves them."""
    side = (env.a, env.b)[index]
    for _ in range(count):
        side.inject(mix.bar0(index))


@cocotb.test()
async def test_port_receive_hold(dut):
    """Receive beats with gaps and two starts per beat while the bridge holds ready for its request queue and
    for posted buffer space; no beat is lost or reordered."""
    env = Env(dut, watchdog=400000)
    await stress_setup(env, msix=False)
    answers = (Answers(env, env.a), Answers(env, env.b))
    mix = Mix(env, cut_through_share=0.2)
    stalls = StallCount(env.a)
    env.hooks.append(stalls)

    # Fill the request queue of side a with local reads between writes and reads, with gaps on the stream
    for rate in (0.0, 0.3):
        env.a.rx.idle_prob = rate
        env.log.info("request queue: local read floods on side a, idle share %.1f", rate)
        for _ in range(4):
            await local_flood(env, mix, 0, 24)
            mix.burst(6)
        await env.quiesce(max_cycles=40000)
    env.log.info("request queue phase: stream of side a held %d cycles, %d of them with two starts in the beat",
                 stalls.cycles, stalls.two_starts)
    queue_holds = stalls.cycles
    require(env, queue_holds, 1, "cycles of side a's receive stream held for the request queue")

    # Fill the posted buffer toward b with nullified writes among good ones while b withholds its credits
    env.log.info("posted buffer: side b withholds posted credits")
    hold_posted(env.b)
    env.a.rx.idle_prob = 0.1
    for number in range(PH_MAX + 8):
        nullify = number in (20, 21, 35, 50, 51, 52)
        env.a.inject(small_write(0, nullify=nullify))
        if number % 8 == 7:
            env.b.inject(mix.read(1))
    await env.cycles(3000)
    held = stalls.cycles - queue_holds
    env.log.info("posted buffer phase: stream of side a held %d cycles while b withheld its credits", held)
    release_posted(env.b)
    await env.quiesce(max_cycles=40000)
    require(env, held, 1, "cycles of side a's receive stream held for posted buffer space")
    env.a.rx.idle_prob = 0.0

    # Completions and writes back to back on both streams after the holds
    mix.burst(40)
    await env.quiesce(max_cycles=40000)
    env.hooks.remove(stalls)
    require(env, check_reads(env, mix, answers), 100, "reads and local reads with a whole completion set")
    require(env, env.cover["rx two starts in a beat"], 20, "receive beats with two starts")
    await check_idle_occupancy(env)
    await finish(env)
    env.log.info("ports: %s", port_counts(env))
