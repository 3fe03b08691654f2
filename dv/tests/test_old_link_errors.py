# Errors of old-link writes that leave the posted buffer around the function reset

import cocotb
from cocotb.triggers import Event

from tb import tlp as T
from tb.bringup import bar0, config_write, finish, read_counters, read_raw, BAR2_BASE, ALLOWED_RIDS
from tb.contain import contain_setup, counter_raw, relink
from tb.env import Env
from tb.model import CAP_AER, EVENT_NAMES, EVT_CA, EVT_RX_POISONED, EVT_UR, swap32
from tb.msix import enable_msix, message_address, seen_writes, set_msix_control, APB_BAR0
from test_aer import COR_MASK, COR_STATUS, KIND_NAMES, STRANGER, UNCOR_MASK, UNCOR_STATUS
from test_aer_gaps import AdvisoryAerModel, clear_status, DEVICE_CONTROL, MISS_ADDRESS, STATUS_COMMAND

A, B = 0, 1
WRITER = ALLOWED_RIDS[0]
HOST_RID = 0x0000
DEVCTL_REPORTING = 0xF
CMD_SERR = 1 << 8
ERROR_VECTOR = 33 % 32
ERRORS = (EVT_UR, EVT_CA, EVT_RX_POISONED)
APB_ERR_FIRST = 0x200
APB_ERR_LAST = 0x214
PEEK_TAGS = range(0x80, 0x100)
HOT_LINK_CYCLES = 200
LINK_DOWN_CYCLES = 2048
SETTLE_CYCLES = 200
# Enough writes ahead of the erroring ones to fill the posted queue toward b, so that these stay in the buffer
WRITES_AHEAD = 16
ROUNDS = ((True, "hot reset pulse"), (False, "link-down of 2,048 cycles"))

# Requests that keep the flush of the old link going after the old writes leave, and its measurement
FLUSH_WRITES = 12
APB_NOISE = 60
APB_POLLS = 40
FLUSH_MARGIN = 8
LUT_HI = 0x800 + 8 * 200 + 4
WIN_CTRL = 0x004
WINDOWS_OPEN = 0x6

# Registers read back after the old writes left: name, offset, shift and mask of the compared field
PEEKED = (("uncorrectable status", UNCOR_STATUS, 0, 0xFFFFFFFF), ("correctable status", COR_STATUS, 0, 0xFFFFFFFF),
          ("AER control (First Error Pointer)", CAP_AER + 0x18, 0, 0xFFFFFFFF),
          ("header log 0", CAP_AER + 0x1C, 0, 0xFFFFFFFF), ("header log 1", CAP_AER + 0x20, 0, 0xFFFFFFFF),
          ("header log 2", CAP_AER + 0x24, 0, 0xFFFFFFFF), ("header log 3", CAP_AER + 0x28, 0, 0xFFFFFFFF),
          ("Device Status error bits", DEVICE_CONTROL, 16, 0xF), ("Status", STATUS_COMMAND, 16, 0xFFFF))


class OldLinkAerModel(AdvisoryAerModel):
    """AER model of test_aer_gaps with the function reset of Device Status and Signaled Target Abort.

    While late is set, errors of side a leave every AER register, Device Status and the Status register
    alone, and the bridge model only counts and logs them, as for an old-link write whose error is raised
    after function a was reset.
    """

    def __init__(self, env):
        self.late = False
        super().__init__(env)
        model = env.model
        plain = model.event

        def event(index, number, header=None):
            function = model.function[index]
            kept = (function.aer_uncor, function.aer_cor, function.status_err)
            plain(index, number, header)
            if self.late and index == A:
                function.aer_uncor, function.aer_cor, function.status_err = kept
        model.event = event

    def wrap(self, function):
        super().wrap(function)
        index = function.index
        plain_down_reset = function.down_reset

        def down_reset():
            self.device_status[index] = 0
            self.target_abort[index] = False
            plain_down_reset()
        function.down_reset = down_reset

    def error(self, index, number, header):
        if self.late and index == A:
            self.env.log.info("model: %s of side a raised after the function reset, AER left alone",
                              EVENT_NAMES[number])
            return
        super().error(index, number, header)

    def write(self, index, offset, value, be):
        # Keep the bridge model's copy of the status bits, from which it raises the error vector
        super().write(index, offset, value, be)
        function = self.env.model.function[index]
        mask = sum(0xFF << (8 * i) for i in range(4) if be >> i & 1)
        if offset == UNCOR_STATUS:
            function.aer_uncor &= ~(value & mask)
        elif offset == COR_STATUS:
            function.aer_cor &= ~(value & mask)


class SideWatch:
    """Configuration reads, error messages and error-vector writes of side a, kept away from the scoreboard.

    The shim decodes nothing on a from its down event until its link is up again, so message starts of that
    time are read from the port here.
    """

    def __init__(self, env, aer):
        self.env = env
        self.aer = aer
        self.down_messages = []
        self.vectors = []
        self.catch_vectors = False
        self.requests = {}
        self.answers = {}
        self.next_tag = 0
        env.hooks.append(self.raw_starts)
        original = env.a.tx.on_tlp

        def hook(raw):
            if raw.type == T.TYPE_CPL and self.take_answer(raw):
                return
            if self.catch_vectors and raw.type == T.TYPE_MEM and raw.has_data and \
                    T.parse(raw.dws)["address"] == message_address(A, ERROR_VECTOR):
                self.vectors.append(env.cycle)
                env.log.info("side a sent an error-vector MSI-X write in cycle %d", env.cycle)
                return
            original(raw)
        env.a.tx.on_tlp = hook

    def raw_starts(self, cycle):
        side = self.env.a
        if self.env.in_reset or not (side.down_noted or not side.link):
            return
        tx = side.tx_sig
        if not int(tx["valid"].value) or not int(tx["ready"].value):
            return
        data = tx["data"].value.to_unsigned()
        sop = tx["sop"].value.to_unsigned()
        for half in range(2):
            if not sop >> half & 1:
                continue
            dw0 = data >> (512 * half) & 0xFFFFFFFF
            dw1 = data >> (512 * half + 32) & 0xFFFFFFFF
            if dw0 >> 24 & 0x18 == 0x10 and dw1 & 0xFF in KIND_NAMES:
                self.down_messages.append((cycle, dw1 & 0xFF))
                self.env.log.info("side a sent %s in cycle %d while down", KIND_NAMES[dw1 & 0xFF], cycle)

    def messages_since(self, cycle):
        seen = sorted(self.down_messages + self.aer.messages[A])
        return [(when, KIND_NAMES[code]) for when, code in seen if when >= cycle]

    def take_answer(self, raw):
        fields = T.parse(raw.dws)
        request = self.requests.pop(fields["tag"], None) if fields["rid"] == HOST_RID else None
        if request is None:
            return False
        local = self.env.scoreboard.local[A]
        local[:] = [item for item in local if getattr(item, "source", None) is not request]
        value = swap32(raw.dws[3]) if raw.has_data else None
        self.answers[fields["tag"]] = (fields["status"], value)
        return True

    async def config_read(self, offset):
        """Configuration read of function a with a raw request; its answer is returned, not compared."""
        env = self.env
        function = env.model.function[A]
        tag = PEEK_TAGS[self.next_tag % len(PEEK_TAGS)]
        self.next_tag += 1
        header = [T.dw0(T.FMT_3DW, T.TYPE_CFG0, 1), (HOST_RID << 16) | (tag << 8) | 0xF,
                  (function.bus << 24) | (function.dev << 19) | offset]
        self.requests[tag] = env.a.inject(T.RawTlp(header))
        await env.wait_for(lambda: tag in self.answers, 2000, "the configuration read of %#x on a" % offset)
        status, value = self.answers.pop(tag)
        env.check(status == T.CPL_SC, "configuration read of %#x on a ended with status %d" % (offset, status))
        return value


class HeldWrites:
    """Posted header credits of b withheld, with the writes waiting for them left out of quiescence."""

    def __init__(self, env):
        self.env = env
        self.sources = set()
        board = env.scoreboard
        self.plain = board.pending
        board.pending = self.pending

    def pieces(self):
        return [piece for piece in self.env.scoreboard.posted[B] if id(piece.source) in self.sources]

    def pending(self):
        return self.plain() - sum(1 for piece in self.pieces() if not getattr(piece, "optional", False))

    def hold(self):
        side = self.env.b
        side.tx.mode[0] = "starve"
        side.tx.release(0)
        side.tx.limit[0] = side.tx.consumed[0]

    def release(self):
        side = self.env.b
        side.tx.limit[0] = (side.tx.consumed[0] + side.tx_fc_init[0]) % 256
        side.tx.mode[0] = "free"

    async def wait_out(self, what):
        await self.env.wait_for(lambda: not self.pieces(), 4000, what)
        self.sources.clear()


class Bench:
    def __init__(self, env, aer):
        self.env = env
        self.aer = aer
        self.watch = SideWatch(env, aer)
        self.held = HeldWrites(env)

    async def start_round(self, number):
        """Old link of a: reporting on, MSI-X off, status, logs and counters noted."""
        env = self.env
        function = env.model.function[A]
        await set_msix_control(env, A, enable=False)
        await config_write(env, A, DEVICE_CONTROL, (function.devctl & 0xFFF0) | DEVCTL_REPORTING)
        await config_write(env, A, STATUS_COMMAND, function.command | CMD_SERR)
        await clear_status(env, self.aer, A)
        await env.a.apb.write(APB_ERR_FIRST, 1 << 31)
        self.counts = {event: await counter_raw(env, A, event) for event in ERRORS}
        self.held.hold()

    async def send_old_writes(self, number, late):
        """Good writes, then a poisoned, a completer-abort and an unsupported write, and a good one behind."""
        env = self.env
        base = BAR2_BASE[A] + 0x20000 * (number + 1)
        writes = [T.mem_write(base + 0x8000 + 0x40 * slot, bytes(range(slot, slot + 32)), rid=WRITER)
                  for slot in range(WRITES_AHEAD)]
        writes += [T.mem_write(base, bytes(range(256)), rid=WRITER),
                  T.mem_write(base + 0x1000, bytes(range(64)), rid=WRITER, ep=1),
                  T.mem_write(base + 0x2000, bytes(range(16)), rid=STRANGER),
                  T.mem_write(MISS_ADDRESS + 0x100 * number, bytes(range(16)), rid=WRITER),
                  T.mem_write(base + 0x3000, bytes(range(32, 48)), rid=WRITER)]
        self.aer.late = late
        for raw in writes:
            env.a.inject(raw)
        await env.wait_for(lambda: writes[-1].done_cycle is not None, 2000, "the old writes to be taken on a")
        self.aer.late = False
        self.held.sources.update(id(raw) for raw in writes)
        self.writes = writes
        env.log.info("old writes taken on a by cycle %d, held in the posted buffer", writes[-1].done_cycle)
        return writes

    async def go_down(self, hot):
        """Hot reset pulse or link-down of a; return the first cycle in which a is down."""
        env = self.env
        if hot:
            env.a.hot_reset()
            down = env.cycle + 2
        else:
            env.a.link_down()
            down = env.cycle + 1
        env.log.info("a goes down (%s) in cycle %d", "hot reset pulse" if hot else "link-down", down)
        return down

    async def come_back(self, hot):
        """Take the link down after a pulse, wait, enumerate a again and set up the new host."""
        env = self.env
        if hot:
            await env.cycles(HOT_LINK_CYCLES)
            env.a.link_down()
            await env.cycles(40)
        else:
            await env.cycles(LINK_DOWN_CYCLES)
        await relink(env, A, mps=256, mrrs=512)

        # New host: every reporting enable, SERR#, AER unmasked and the error vector of MSI-X
        function = env.model.function[A]
        await config_write(env, A, DEVICE_CONTROL, (function.devctl & 0xFFF0) | DEVCTL_REPORTING)
        await config_write(env, A, STATUS_COMMAND, function.command | CMD_SERR)
        await config_write(env, A, UNCOR_MASK, 0)
        await config_write(env, A, COR_MASK, 0)
        await enable_msix(env, A, vectors=(ERROR_VECTOR,))
        env.log.info("new host of a: reporting enabled, AER unmasked, MSI-X error vector %d on", ERROR_VECTOR)

    async def check_function(self, what, since):
        """Registers of function a, messages and error vectors, counters and error logs against the models."""
        env = self.env
        problems = []
        function = env.model.function[A]
        for name, offset, shift, mask in PEEKED:
            seen = await self.watch.config_read(offset) >> shift & mask
            want = function.cfg_read(offset) >> shift & mask
            if seen != want:
                problems.append("%s reads %#x, expected %#x" % (name, seen, want))
        messages = self.watch.messages_since(since)
        if messages:
            problems.append("error messages left on a (cycle, kind): %s" % messages)
        vectors = [cycle for cycle in self.watch.vectors if cycle >= since]
        if vectors:
            problems.append("error-vector MSI-X writes left on a in cycles %s" % vectors)

        # Each error counted once, and the completer abort and unsupported write logged in order
        for event in ERRORS:
            seen = await counter_raw(env, A, event) - self.counts[event]
            if seen != 1:
                problems.append("%s of a rose by %d, expected 1" % (EVENT_NAMES[event], seen))
        for label, address, event, raw in (("first", APB_ERR_FIRST, EVT_CA, self.writes[-3]),
                                           ("last", APB_ERR_LAST, EVT_UR, self.writes[-2])):
            code, _ = await read_raw(env, address)
            header = [(await read_raw(env, address + 4 * (word + 1)))[0] for word in range(4)]
            want = list(raw.dws[:raw.hdr_dw]) + [0] * (4 - raw.hdr_dw)
            if code != (1 << 31) | event or header != want:
                problems.append("%s error log %#010x %s, expected %#010x %s" % (
                    label, code, ["%08x" % word for word in header], (1 << 31) | event,
                    ["%08x" % word for word in want]))
        for problem in problems:
            env.log.error("%s: %s", what, problem)
        env.check(not problems, "%s: %s" % (what, "; ".join(problems)))

    async def check_reporting(self, what):
        """An unexpected completion on the new link sends ERR_NONFATAL and the error vector."""
        env = self.env
        self.watch.catch_vectors = False
        raised, sent = self.aer.snapshot(A)
        vectors = seen_writes(env, A)
        function = env.model.function[A]
        env.a.inject(T.completion(0x0500, T.CPL_SC, function.rid(), 0x3F, 4, 0, data=[0x12345678]))
        await env.quiesce()
        await env.cycles(100)
        self.aer.expect_messages(A, raised, sent, what + ", unexpected completion on the new link")
        env.check(seen_writes(env, A) - vectors == 1, "%s: the unexpected completion on the new link sent %d "
                  "MSI-X writes, expected the error vector once" % (what, seen_writes(env, A) - vectors))
        await clear_status(env, self.aer, A)
        await read_counters(env)


async def setup(dut):
    env = Env(dut, watchdog=250000)
    await contain_setup(env)
    return Bench(env, OldLinkAerModel(env))


async def late_round(bench, number, hot, name):
    """The old writes wait for b's credits until a's new host has enabled every report."""
    env = bench.env
    what = "%s, writes released after the function reset" % name
    await bench.start_round(number)
    writes = await bench.send_old_writes(number, late=True)
    since = writes[0].done_cycle
    bench.watch.catch_vectors = True
    await env.cycles(SETTLE_CYCLES)
    await bench.go_down(hot)
    await bench.come_back(hot)
    await clear_status(env, bench.aer, A)

    # Release b's credits long after the function reset
    env.log.info("%s: b grants posted credits in cycle %d", what, env.cycle + 1)
    bench.held.release()
    await bench.held.wait_out("the old writes to leave on b")
    await env.quiesce()
    await env.cycles(100)
    env.log.info("%s: last old write left on b in cycle %d", what, writes[-1].egress_first_beat)
    await bench.check_function(what, since)
    await bench.check_reporting(what)


async def early_round(bench, number, hot, name):
    """The old writes leave while lookup-table writes keep the flush of a's old link going."""
    env = bench.env
    what = "%s, writes released in the flush" % name
    await bench.start_round(number)
    writes = await bench.send_old_writes(number, late=False)
    since = writes[0].done_cycle
    bench.watch.catch_vectors = True
    await env.cycles(SETTLE_CYCLES)

    # Slow the register arbiter and queue lookup-table writes behind the old writes
    # Each one changes translation state, so it holds the next request at the commit stage.
    noise = [queue_read(env.a.apb, 0x0000) for _ in range(APB_NOISE)]
    behind = [env.a.inject(T.mem_write(bar0(env, A) + LUT_HI + 8 * slot, bytes(4), rid=HOST_RID))
              for slot in range(FLUSH_WRITES)]

    await env.wait_for(lambda: behind[-1].done_cycle is not None, 4000, "the lookup-table writes to be taken on a")
    down = await bench.go_down(hot)

    # Poll WIN_CTRL of a, which keeps the old link's value until the function reset
    polls = [queue_read(env.b.apb, APB_BAR0[A] + WIN_CTRL) for _ in range(APB_POLLS)]
    await env.wait_for(lambda: env.cycle >= down, 4, "the down event")
    bench.held.release()
    released = env.cycle + 1
    await bench.held.wait_out("the old writes to leave on b")
    await env.wait_for(lambda: all(item["rdata"] is not None for item in polls + noise), 4000, "the APB polls")

    # The write behind the erroring ones must have left well before the function reset
    marked = [item["start"] for item in polls if item["rdata"] == WINDOWS_OPEN]
    cleared = [item["start"] for item in polls if item["rdata"] == 0]
    last_out = writes[-1].egress_first_beat
    env.log.info("%s: down in cycle %d, credits from cycle %d, last old write out in cycle %d, WIN_CTRL "
                 "read as open in an APB read started in cycle %s, as reset from %s", what, down, released,
                 last_out, max(marked) if marked else None, min(cleared) if cleared else None)
    env.check(marked and max(marked) >= last_out + FLUSH_MARGIN,
              "%s: the function reset came too early for the test (last old write out in cycle %d, WIN_CTRL "
              "read as open last in an access started in cycle %s)" % (what, last_out,
                                                                    max(marked) if marked else None))
    env.check(cleared, "%s: WIN_CTRL of a never read as reset during the polls" % what)

    await bench.come_back(hot)
    await bench.check_function(what, since)
    await bench.check_reporting(what)


def queue_read(driver, address):
    """Queue an unchecked APB read without waiting for it."""
    item = {"write": False, "addr": address, "data": 0, "strb": 0, "nocheck": True, "event": Event(),
            "rdata": None, "slverr": None}
    driver.queue.append(item)
    return item


@cocotb.test()
async def test_late_old_error_after_reset(dut):
    """Poisoned, CA and UR writes of a's old link leave after its function reset: counted and logged only."""
    bench = await setup(dut)
    for number, (hot, name) in enumerate(ROUNDS):
        await late_round(bench, number, hot, name)
    await finish(bench.env)


@cocotb.test()
async def test_early_old_error_before_reset(dut):
    """The same writes leave in the flush of a's old link: logged under the old configuration, no message."""
    bench = await setup(dut)
    for number, (hot, name) in enumerate(ROUNDS):
        await early_round(bench, number, hot, name)
    await finish(bench.env)
