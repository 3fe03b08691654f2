# Errors of the old link's requests after a down event

import cocotb
from cocotb.triggers import Event

from tb import tlp as T
from tb.bringup import config_read, config_write, finish, read_counters, BAR2_BASE, ALLOWED_RIDS
from tb.contain import check_idle_occupancy, contain_setup, counter_raw, relink
from tb.env import Env
from tb.model import CAP_AER, CAP_EXP, EVT_RX_POISONED, EVT_UR

DOWN = 1
UNCOR_STATUS = CAP_AER + 0x04
COR_STATUS = CAP_AER + 0x10
AER_CONTROL = CAP_AER + 0x18
HEADER_LOG = CAP_AER + 0x1C
DEVICE_CONTROL = CAP_EXP + 0x08
UR_BIT = 1 << 20
POISONED_BIT = 1 << 12
UR_POSITION = 20
DEVCTL_REPORTING = 0xF
CMD_SERR = 1 << 8
MESSAGE_CODES = {0x30: "ERR_COR", 0x31: "ERR_NONFATAL", 0x33: "ERR_FATAL"}
READS_AHEAD = 3
WRITES_BEHIND = 4
SPAD = 0x500
APB_NOISE = 40
CYCLES_PER_US = 400
FIRST_TAG = 0x40
HOT_LINK_CYCLES = 200
BRIDGE_ID = 0x0000


def config_read_raw(bus, offset, tag):
    """Type 0 configuration read from requester 0000h, sent past the root complex model."""
    return T.RawTlp([T.dw0(T.FMT_3DW, T.TYPE_CFG0, 1), (tag << 8) | 0xF, (bus << 24) | (offset & 0xFFC)])


def queue_apb_noise(env, count):
    """Keep both APB ports busy with reads, so the register arbiter serves the receive queue more slowly."""
    for side in (env.a, env.b):
        for _ in range(count):
            side.apb.queue.append({"write": False, "addr": BRIDGE_ID, "data": 0, "strb": 0, "nocheck": True,
                                   "event": Event(), "rdata": None, "slverr": None})


class MessageWatch:
    """Takes ERR_COR, ERR_NONFATAL and ERR_FATAL off both transmit streams and keeps their cycles.

    The shim decodes no egress of a side from its down event until its link is up again, so the
    starts of that time are read from the port here.
    """

    def __init__(self, env):
        self.env = env
        self.seen = [[], []]
        for index, side in enumerate((env.a, env.b)):
            self.intercept(index, side)
        env.hooks.append(self.raw_starts)

    def raw_starts(self, cycle):
        for index, side in enumerate((self.env.a, self.env.b)):
            if self.env.in_reset or not (side.down_noted or not side.link):
                continue
            tx = side.tx_sig
            if not int(tx["valid"].value) or not int(tx["ready"].value):
                continue
            data = tx["data"].value.to_unsigned()
            sop = tx["sop"].value.to_unsigned()
            for half in range(2):
                if not sop >> half & 1:
                    continue
                dw0 = data >> (512 * half) & 0xFFFFFFFF
                dw1 = data >> (512 * half + 32) & 0xFFFFFFFF
                if dw0 >> 24 & 0x18 == 0x10 and dw1 & 0xFF in MESSAGE_CODES:
                    self.seen[index].append((cycle, dw1 & 0xFF))
                    self.env.log.info("side %s sent %s in cycle %d while down", "ab"[index],
                                      MESSAGE_CODES[dw1 & 0xFF], cycle)

    def intercept(self, index, side):
        original = side.tx.on_tlp

        def hook(raw):
            if raw.type & 0x18 == 0x10 and (raw.dws[1] & 0xFF) in MESSAGE_CODES:
                code = raw.dws[1] & 0xFF
                self.seen[index].append((self.env.cycle, code))
                self.env.log.info("side %s sent %s in cycle %d", "ab"[index], MESSAGE_CODES[code], self.env.cycle)
                return
            original(raw)
        side.tx.on_tlp = hook

    def since(self, index, cycle):
        return [(when, MESSAGE_CODES[code]) for when, code in self.seen[index] if when >= cycle]


async def enable_reporting(env, index):
    """Set every error reporting enable of Device Control and SERR# Enable."""
    function = env.model.function[index]
    await config_write(env, index, DEVICE_CONTROL, (function.devctl & 0xFFF0) | DEVCTL_REPORTING)
    await config_write(env, index, 0x04, (function.command | CMD_SERR) & 0xFFFF)


async def clear_errors(env, index):
    function = env.model.function[index]
    await config_write(env, index, UNCOR_STATUS, 0xFFFFFFFF)
    await config_write(env, index, COR_STATUS, 0xFFFFFFFF)
    await config_write(env, index, DEVICE_CONTROL, (0xF << 16) | (function.devctl & 0xFFFF))


def unsupported_write():
    return T.mem_write(0x7F00_0000, bytes(range(16)), rid=ALLOWED_RIDS[0])


def poisoned_write():
    return T.mem_write(BAR2_BASE[DOWN] + 0x3000, bytes(range(64)), rid=ALLOWED_RIDS[0], ep=1)


async def read_expected(env, offset, want):
    """Configuration read of b for a register that the bridge model leaves at zero, predicted as want."""
    function = env.model.function[DOWN]
    plain = function.cfg_read
    function.cfg_read = lambda where: want if where == offset else plain(where)
    try:
        return await config_read(env, DOWN, offset)
    finally:
        function.cfg_read = plain


async def sanity_message(env, watch):
    """One unsupported write on the live link must send ERR_NONFATAL, so that the later checks can fail."""
    start = env.cycle
    env.b.inject(unsupported_write())
    await env.quiesce()
    await env.cycles(50)
    sent = watch.since(DOWN, start)
    env.check([name for _, name in sent] == ["ERR_NONFATAL"],
              "b: an unsupported write on the live link sent %s, expected one ERR_NONFATAL" % sent)


async def error_at_down(env, watch, hot, make, status_bit, round_number):
    """Queue register reads and then an erroring write on b, go down once the write is taken, and come back."""
    what = "%s, %s" % ("hot reset" if hot else "link-down", "poisoned write" if status_bit == POISONED_BIT else
                       "unsupported write")
    await clear_errors(env, DOWN)
    await env.quiesce()
    ur_before = await counter_raw(env, DOWN, EVT_UR)
    poisoned_before = await counter_raw(env, DOWN, EVT_RX_POISONED)

    # Queue the write between register accesses and go down once the last one is taken
    # The APB reads slow the register arbiter, so the write is committed after the down event and
    # the scratchpad writes behind it keep the flush going after its error has been raised.
    queue_apb_noise(env, APB_NOISE)
    bus = env.model.function[DOWN].bus
    base = env.model.function[DOWN].bar_base(0)
    for number in range(READS_AHEAD):
        env.b.inject(config_read_raw(bus, 0x00, FIRST_TAG + READS_AHEAD * round_number + number))
    write = env.b.inject(make())
    behind = [env.b.inject(T.mem_write(base + SPAD + 4 * number, (0x5A00 + number).to_bytes(4, "little"), rid=0))
              for number in range(WRITES_BEHIND)]
    await env.wait_for(lambda: behind[-1].done_cycle is not None, 4000, "the requests to be taken on b")

    # Keep the link up after a hot reset pulse until the old link is long committed
    down = env.cycle + 1
    if hot:
        env.b.hot_reset()
        await env.next_cycle()
        await env.cycles(HOT_LINK_CYCLES)
    env.b.link_down()
    env.log.info("%s: write taken in cycle %d, down event in cycle %d, link_up low from cycle %d", what,
                 write.done_cycle, down, env.cycle + 1)

    # Come back after a short pulse or some microseconds down
    await env.cycles(40 if hot else 4 * CYCLES_PER_US)
    await relink(env, DOWN, mps=256, mrrs=512)
    await env.cycles(100)

    # No message toward b from the down event on
    late = watch.since(DOWN, down)
    env.check(not late, "%s: error messages sent toward b after its down event (cycle, kind): %s" % (what, late))

    # Counted and logged under the old configuration, Device Status cleared by the function reset
    ur_count = await counter_raw(env, DOWN, EVT_UR) - ur_before
    poisoned_count = await counter_raw(env, DOWN, EVT_RX_POISONED) - poisoned_before
    want_ur, want_poisoned = (1, 0) if status_bit == UR_BIT else (0, 1)
    env.check((ur_count, poisoned_count) == (want_ur, want_poisoned),
              "%s: UR and RX_POISONED of b counted %d and %d, expected %d and %d" % (
                  what, ur_count, poisoned_count, want_ur, want_poisoned))
    status = await config_read(env, DOWN, UNCOR_STATUS)
    env.check(status == status_bit, "%s: uncorrectable status of b reads %#010x after the reset, expected %#010x" % (
        what, status, status_bit))
    if status_bit == UR_BIT:
        want = list(write.dws[:write.hdr_dw]) + [0] * (4 - write.hdr_dw)
        pointer = await read_expected(env, AER_CONTROL, UR_POSITION) & 0x1F
        header = [await read_expected(env, HEADER_LOG + 4 * word, want[word]) for word in range(4)]
        env.check(pointer == UR_POSITION and header == want,
                  "%s: First Error Pointer %d and header log %s, expected %d and %s" % (
                      what, pointer, ["%08x" % word for word in header], UR_POSITION,
                      ["%08x" % word for word in want]))
    device_status = (await config_read(env, DOWN, DEVICE_CONTROL)) >> 16 & 0xF
    env.check(device_status == 0, "%s: Device Status of b reads %#x after the function reset, expected 0" % (
        what, device_status))

    # The new link reports again once its host enables it
    await enable_reporting(env, DOWN)
    await sanity_message(env, watch)
    await clear_errors(env, DOWN)
    await read_counters(env)


async def down_commit(dut, hot):
    env = Env(dut, watchdog=300000)
    await contain_setup(env)
    watch = MessageWatch(env)
    await enable_reporting(env, DOWN)
    await sanity_message(env, watch)
    for round_number, (make, status_bit) in enumerate(((unsupported_write, UR_BIT),
                                                       (poisoned_write, POISONED_BIT))):
        await error_at_down(env, watch, hot, make, status_bit, round_number)
    await env.quiesce()
    await check_idle_occupancy(env)
    await finish(env)


@cocotb.test()
async def test_hot_reset_error_commit(dut):
    """Hot reset pulse while an unsupported or poisoned write waits in the receive queue of b."""
    await down_commit(dut, hot=True)


@cocotb.test()
async def test_link_down_error_commit(dut):
    """Link-down of some microseconds while an unsupported or poisoned write waits in the receive queue of b."""
    await down_commit(dut, hot=False)
