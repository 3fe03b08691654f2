# Posted credits across rst_n with the link up

import random

import cocotb

from tb import tlp as T
from tb.bringup import (bring_up, finish, open_windows, program_ids, read_counters, ALLOWED_RIDS, BAR2_BASE,
                        BAR4_BASE, DEVICE)
from tb.contain import counter_raw, Answers
from tb.env import Env
from tb.model import EVT_RX_OVERFLOW, INIT_ADVERTISEMENT, PH_MAX, swap32
from tb.shim import HELD_MAX
from tb.stream import DATA_MOD, HDR_MOD

TYPE_NAMES = ("PH", "PD", "NPH", "NPD")
RESET_CYCLES = (1, 2, 3, 4, 5)
INIT_VALID_CYCLES = 160
# Cycles watched after m_rxfc_x_init_valid rises, well past the first posted return it could trigger
WATCH_CYCLES = 600
CONFIG_OFFSETS = (0x00, 0x04, 0x18, 0x20)
CONFIG_BUS = 1
RAW_TAG = 0x90
# Posted writes sent in the first cycles after reset see the reset Max Payload Size
RESET_MPS_BYTES = 128
WINDOW_MPS_BYTES = 512
UNIT_BYTES = 16
TAKE_CYCLES = 4000
CONTAINMENT_WAIT = 2200


class CreditLedger:
    """What the link partner of one side holds, checked at every credit return of the bridge."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.release_cycle = None
        self.init_rise = None
        self.posted_returns = 0
        self.returns = [0] * 4
        self.forward = side.credit_return
        side.credit_return = self.returned
        env.hooks.append(self.tick)

    def holds(self):
        rx = self.side.rx
        return [(rx.limit[index] - rx.consumed[index]) % (HDR_MOD if index % 2 == 0 else DATA_MOD)
                for index in range(4)]

    def start(self, release_cycle):
        self.release_cycle = release_cycle
        self.init_rise = None
        self.returns = [0] * 4

    def since(self, cycle):
        parts = []
        if self.release_cycle is not None:
            parts.append("%d cycles after rst_n rose" % (cycle - self.release_cycle))
        if self.init_rise is not None:
            parts.append("%d after m_rxfc_%s_init_valid rose" % (cycle - self.init_rise, self.side.name))
        return " and ".join(parts) or "before any reset"

    def tick(self, cycle):
        if self.env.in_reset or self.release_cycle is None or self.init_rise is not None:
            return
        if int(self.side.init_valid_sig.value):
            self.init_rise = cycle

    def returned(self, index, amount, cycle):
        modulus = HDR_MOD if index % 2 == 0 else DATA_MOD
        after = (self.holds()[index] + amount) % modulus
        self.returns[index] += amount
        if index < 2:
            self.posted_returns += amount
        if after > HELD_MAX[index]:
            self.env.fail("%s: %d %s returned on m_rxfc_%s_%s_ret in cycle %d, %s, so the partner would hold %d %s, "
                          "at most %d (returned since reset: %s)" % (
                              self.side.name, amount, TYPE_NAMES[index], self.side.name,
                              TYPE_NAMES[index].lower(), cycle, self.since(cycle), after, TYPE_NAMES[index],
                              HELD_MAX[index], describe(self.returns)))
        self.forward(index, amount, cycle)


def describe(values):
    return ", ".join("%d %s" % (value, name) for value, name in zip(values, TYPE_NAMES))


def config_read_raw(offset, tag):
    return T.RawTlp([T.dw0(T.FMT_3DW, T.TYPE_CFG0, 1), (tag << 8) | 0xF, (CONFIG_BUS << 24) | (offset & 0xFFC)])


def unclaimed_writes(index):
    """Posted writes of up to the reset Max Payload Size that hit no BAR of a reset function, one per PH credit."""
    writes = []
    for number in range(PH_MAX):
        size = 4 * random.randint(1, RESET_MPS_BYTES // 4)
        data = bytes(random.getrandbits(8) for _ in range(size))
        writes.append(T.mem_write(BAR2_BASE[index] + RESET_MPS_BYTES * number, data, rid=random.choice(ALLOWED_RIDS)))
    return writes


def credit_writes(index, headers, units):
    """Window writes from side index that take exactly headers PH and units PD credits."""
    most = WINDOW_MPS_BYTES // UNIT_BYTES
    sizes = [1] * headers
    extra = units - headers
    while extra:
        number = random.randrange(headers)
        if sizes[number] < most:
            sizes[number] += 1
            extra -= 1
    writes = []
    for size in sizes:
        length = UNIT_BYTES * size - 4 * random.randint(0, 3)
        base = random.choice((BAR2_BASE, BAR4_BASE))[index]
        offset = random.randrange(0, 1 << 20, WINDOW_MPS_BYTES)
        data = bytes(random.getrandbits(8) for _ in range(length))
        writes.append(T.mem_write(base + offset, data, rid=random.choice(ALLOWED_RIDS)))
    return writes


def release_posted(side):
    """Grant the whole posted header and data credit again, and each credit back as soon as it is used."""
    for index in (0, 1):
        modulus = HDR_MOD if index == 0 else DATA_MOD
        side.tx.limit[index] = (side.tx.consumed[index] + side.tx_fc_init[index]) % modulus
        side.tx.held[index] = 0
        side.tx.mode[index] = "free"


def start_reset(env, cycles, down=()):
    """Take rst_n low for cycles; sides named in down go down with it, the others keep link_up high.

    Return the first cycle after reset. Stimulus queued before it ends is offered in that cycle.
    """
    env.in_reset = True
    env.dut.rst_n.value = 0
    for side in (env.a, env.b):
        if side.name in down:
            side.link_down()
        side.apb.reset()
        side.tx.current = None

        # Restart the transmit credit counts of a link that stays up, because the bridge restarts its
        # CREDITS_CONSUMED at reset. At quiescence the link partner holds its whole initial grant again.
        if side.link:
            side.tx.link_up(side.tx_fc_init, side.tx_fc_inf)
    env.model.reset()
    env.scoreboard.reset()
    env.release_cycle = env.cycle + cycles
    return env.release_cycle


async def enumerate_again(env, kept):
    """Identities over APB, a new root complex enumeration of both functions and both direct windows."""
    await program_ids(env)
    for side in (env.a, env.b):
        # Give a side that kept its link a new root complex, whose initial grant is what its partner holds now
        if side.name in kept:
            env.check(side.rc_debt == [0, 0, 0, 0], "%s: raw stimulus credits %s still owed before the new root "
                      "complex" % (side.name, side.rc_debt))
            side._make_rc()
        env.log.info("enumerating side %s again", side.name)
        await side.rc.enumerate(timeout=20, timeout_unit="us")
        device = side.rc.find_device(DEVICE)
        env.check(device is not None, "%s: root complex did not find the function after reset" % side.name)
        await device.enable_device()
        await device.set_master()
        side.device = device
    await open_windows(env)


def check_full(env, ledgers, what):
    for ledger in ledgers:
        holds = ledger.holds()
        env.log.info("partner of side %s holds %s %s", ledger.side.name, describe(holds), what)
        env.check(holds == list(HELD_MAX), "partner of side %s holds %s %s, expected %s" % (
            ledger.side.name, describe(holds), what, describe(HELD_MAX)))


async def check_no_overflow(env, what):
    for index in range(2):
        count = await counter_raw(env, index, EVT_RX_OVERFLOW)
        env.check(count == 0, "RX_OVERFLOW of side %s counts %d %s" % ("ab"[index], count, what))


async def reset_round(env, ledgers, answers, number, cycles, down, early):
    """One reset with the given sides down across it and its checks up to quiescence."""
    sides = {ledger.side.name: ledger for ledger in ledgers}
    kept = [name for name in "ab" if name not in down]
    await env.quiesce()
    check_full(env, ledgers, "before reset")

    # Reset with a configuration read waiting on every side
    env.log.info("round %d: rst_n low for %d cycles at cycle %d, links kept up: %s, down: %s, unclaimed writes "
                 "from: %s", number, cycles, env.cycle, ", ".join(kept) or "none", ", ".join(down) or "none",
                 early or "none")
    release = start_reset(env, cycles, down)
    reads = {}
    for name in "ab":
        sides[name].start(release)
        reads[name] = config_read_raw(CONFIG_OFFSETS[number % len(CONFIG_OFFSETS)], RAW_TAG + number)

    # Queue the reads and any unclaimed writes for the first cycle after reset
    for name in kept:
        side = env.sides[name]
        side.inject(reads[name])
        if name == early:
            for raw in unclaimed_writes("ab".index(name)):
                side.inject(raw)
    await env.wait_for(lambda: not env.in_reset, cycles + 5, "reset release")
    env.log.info("round %d: rst_n rose, first cycle %d", number, release)

    # Bring the down sides up, a configuration read waiting for their first cycle
    for name in down:
        side = env.sides[name]
        side.inject(reads[name])
        await side.link_up()
        env.log.info("round %d: side %s up in cycle %d with %s", number, name, side.link_up_cycle,
                     side.init_values[:4])
        env.check(side.init_values == INIT_ADVERTISEMENT, "side %s advertised %s after reset, expected %s" % (
            name, side.init_values, INIT_ADVERTISEMENT))

    # Watch the returns well past the rise of init_valid
    def watched():
        return all(ledger.init_rise is not None and env.cycle >= ledger.init_rise + WATCH_CYCLES
                   for ledger in ledgers)
    await env.wait_for(watched, INIT_VALID_CYCLES + WATCH_CYCLES + 400, "init_valid and %d cycles after it"
                       % WATCH_CYCLES)
    for ledger in ledgers:
        late = ledger.init_rise - release
        env.log.info("round %d: m_rxfc_%s_init_valid rose %d cycles after rst_n, returns so far %s", number,
                     ledger.side.name, late, describe(ledger.returns))
        env.check(late <= INIT_VALID_CYCLES, "m_rxfc_%s_init_valid rose %d cycles after rst_n, more than %d" % (
            ledger.side.name, late, INIT_VALID_CYCLES))
    await env.quiesce()
    check_full(env, ledgers, "after reset at quiescence")

    # Check the answers of the configuration reads
    for name in "ab":
        raw = reads[name]
        seen = answers[name].seen.get((0x0000, RAW_TAG + number), [])
        env.check(len(seen) == 1, "side %s: %d completions for the configuration read after reset" % (name, len(seen)))
        status = T.parse(seen[0].dws)["status"]
        env.check(status == T.CPL_SC, "side %s: configuration read after reset completed with status %d" % (
            name, status))
        taken = raw.done_cycle - (release if name in kept else env.sides[name].link_up_cycle)
        env.log.info("round %d: configuration read of %#x on side %s taken %d cycles into %s, answered %#010x", number,
                     CONFIG_OFFSETS[number % len(CONFIG_OFFSETS)], name, taken,
                     "the reset release" if name in kept else "the link", swap32(seen[0].dws[3]))
        if name in kept and taken == 0:
            env.cover["configuration read taken in the first cycle after rst_n"] += 1
    await read_counters(env)
    await check_no_overflow(env, "after reset")


async def spend_held_credits(env, ledgers, number):
    """Each partner spends exactly the posted credits it holds while the other side takes no posted TLP."""
    for side in (env.a, env.b):
        side.tx.hold(0)
    bursts = {}
    for ledger in ledgers:
        side = ledger.side
        ph, pd = ledger.holds()[:2]
        bursts[side.name] = credit_writes("ab".index(side.name), ph, pd)
        units = sum(raw.data_credits() for raw in bursts[side.name])
        env.check((len(bursts[side.name]), units) == (ph, pd), "stimulus takes %d PH %d PD, the partner holds %d PH "
                  "%d PD" % (len(bursts[side.name]), units, ph, pd))
        ledger.posted_returns = 0
        env.log.info("round %d: side %s sends %d writes of %d units in all through its windows", number, side.name,
                     ph, pd)
        for raw in bursts[side.name]:
            side.inject(raw)

    # Wait until every write is taken, with no posted transmit credit on either side
    every = [raw for writes in bursts.values() for raw in writes]
    await env.wait_for(lambda: all(raw.done_cycle is not None for raw in every), TAKE_CYCLES,
                       "%d writes within the partners' posted credits to be taken" % len(every))
    for ledger in ledgers:
        env.log.info("round %d: side %s took its writes by cycle %d, partner holds %s, %d posted credits returned",
                     number, ledger.side.name, max(raw.done_cycle for raw in bursts[ledger.side.name]),
                     describe(ledger.holds()), ledger.posted_returns)
        env.check(ledger.posted_returns == 0, "side %s returned %d posted credits while no write could leave" % (
            ledger.side.name, ledger.posted_returns))
    await check_no_overflow(env, "with the partners' posted credits spent")

    # Release the transmit credits and expect every write forwarded
    for side in (env.a, env.b):
        release_posted(side)
    await env.quiesce()
    outcomes = {id(raw): outcome for _, raw, outcome in env.model.outcomes}
    for name, writes in bursts.items():
        kinds = [outcomes[id(raw)][0] if id(raw) in outcomes else "not seen" for raw in writes]
        odd = [(position, kind) for position, kind in enumerate(kinds) if kind != "forward"]
        env.check(not odd, "side %s: writes within the partner's credits not predicted as forwarded (position, "
                  "outcome): %s" % (name, odd[:4]))
        unsure = [raw for raw in writes if outcomes.get(id(raw), ("",))[0] == "forward"
                  and any(getattr(piece, "optional", False) for piece in outcomes[id(raw)][1])]
        env.check(not unsure, "side %s: %d writes predicted as possibly dropped" % (name, len(unsure)))
    check_full(env, ledgers, "after the writes")
    await read_counters(env)


async def credit_case(dut, plan):
    """Rounds of (reset cycles, sides down across rst_n, side that sends unclaimed writes at once)."""
    env = Env(dut, watchdog=600000)
    await bring_up(env, mps=(2, 2))
    ledgers = [CreditLedger(env, env.a), CreditLedger(env, env.b)]
    answers = {side.name: Answers(env, side) for side in (env.a, env.b)}
    for number, (cycles, down, early) in enumerate(plan, 1):
        await reset_round(env, ledgers, answers, number, cycles, down, early)
        await enumerate_again(env, [name for name in "ab" if name not in down])

        # Wait out the model's allowance for the end of a containment, so no write is left unpredicted
        await env.wait_for(lambda: env.model.contained(0) and env.model.contained(1), CONTAINMENT_WAIT,
                           "the model's containment window after reset")
        await spend_held_credits(env, ledgers, number)
    await finish(env)


@cocotb.test()
async def test_reset_link_up_credits(dut):
    """rst_n for 1 to 5 cycles with both links up: partners keep 63 PH 992 PD 32 NPH 64 NPD and may spend them."""
    cycles = list(RESET_CYCLES)
    random.shuffle(cycles)
    await credit_case(dut, [(count, (), None) for count in cycles])


@cocotb.test()
async def test_reset_link_up_one_down(dut):
    """rst_n with one link up and the other down across it, then with both up again."""
    plan = [(random.choice(RESET_CYCLES), ("b",), None), (random.choice(RESET_CYCLES), ("a",), None),
            (random.choice(RESET_CYCLES), (), None)]
    await credit_case(dut, plan)


@cocotb.test()
async def test_reset_link_up_early_writes(dut):
    """Posted writes on every PH credit the partner holds, offered from the first cycle after rst_n."""
    plan = [(1, (), "a"), (5, (), "b"), (random.choice(RESET_CYCLES), ("b",), "a")]
    await credit_case(dut, plan)
