# AER status, logging and error message tests

import collections

import cocotb

from tb import tlp as T
from tb.bringup import (bar0, bring_up, config_read, config_write, finish, program_ids, read_counters, read_raw,
                        set_device_control, BAR2_BASE, DEVICE)
from tb.contain import program_timeouts, relink, take_down
from tb.ecc import find_ring_rams, inject_all_lines
from tb.env import Env
from tb.model import (AER_COR_BIT, AER_UNCOR_BIT, CAP_AER, CAP_EXP, EVT_BAR0_DROP, EVT_CA, EVT_ECC_COR,
                      EVT_ECC_UNCOR, EVT_CPL_UNEXP, EVT_HDR_PARITY, EVT_RX_MALFORMED, EVT_UR,
                      STATUS_SIGNALED_SYSTEM_ERROR)
from tb.peer import HeldPeer
from tb.readmodel import CYCLES_PER_US, ANSWER_SLACK_CYCLES

UNCOR_STATUS = CAP_AER + 0x04
UNCOR_MASK = CAP_AER + 0x08
UNCOR_SEVERITY = CAP_AER + 0x0C
COR_STATUS = CAP_AER + 0x10
COR_MASK = CAP_AER + 0x14
CONTROL = CAP_AER + 0x18
HEADER_LOG = CAP_AER + 0x1C
AER_REGISTERS = (UNCOR_STATUS, UNCOR_MASK, UNCOR_SEVERITY, COR_STATUS, COR_MASK, CONTROL,
                 HEADER_LOG, HEADER_LOG + 4, HEADER_LOG + 8, HEADER_LOG + 12)
REGISTER_NAMES = ("uncorrectable status", "uncorrectable mask", "severity", "correctable status", "correctable mask",
                  "control", "header log 0", "header log 1", "header log 2", "header log 3")

UNCOR_MASK_RESET = 1 << 22
SEVERITY_RESET = (1 << 4) | (1 << 5) | (1 << 13) | (1 << 17) | (1 << 18) | (1 << 22)
COR_MASK_RESET = (1 << 13) | (1 << 14)
HEADER_EVENTS = (EVT_RX_MALFORMED, EVT_UR, EVT_CA, EVT_BAR0_DROP, EVT_CPL_UNEXP, EVT_HDR_PARITY)
ADVISORY_BIT = 1 << 13

MSG_COR, MSG_NONFATAL, MSG_FATAL = 0x30, 0x31, 0x33
KIND_NAMES = {MSG_COR: "ERR_COR", MSG_NONFATAL: "ERR_NONFATAL", MSG_FATAL: "ERR_FATAL"}
DEVCTL_COR, DEVCTL_NONFATAL, DEVCTL_FATAL, DEVCTL_URRE = 1, 2, 4, 8
CMD_SERR = 1 << 8
STRANGER = 0x0999
DEVSTA_COR, DEVSTA_NONFATAL, DEVSTA_FATAL, DEVSTA_UR = 1, 2, 4, 8
DEVICE_CONTROL = CAP_EXP + 0x08


class AerState:
    def __init__(self):
        self.uncor_status = 0
        self.uncor_mask = UNCOR_MASK_RESET
        self.severity = SEVERITY_RESET
        self.cor_status = 0
        self.cor_mask = COR_MASK_RESET
        self.pointer = 0
        self.header = [0, 0, 0, 0]
        self.device_status = 0

    def registers(self):
        return [self.uncor_status, self.uncor_mask, self.severity, self.cor_status, self.cor_mask, self.pointer] + \
            list(self.header)


class AerModel:
    """AER capability of both functions and the error messages they must send, fed by the bridge model's events."""

    def __init__(self, env):
        self.env = env
        self.state = [AerState(), AerState()]
        self.raised = [collections.Counter(), collections.Counter()]
        self.sent = [collections.Counter(), collections.Counter()]
        self.messages = [[], []]
        model = env.model
        original_event = model.event

        def event(index, number, header=None):
            original_event(index, number, header)
            self.error(index, number, header)
        model.event = event
        model.sends_system_error = lambda function, number, header: False
        for function in model.function:
            self.wrap(function)
        for side in (env.a, env.b):
            self.intercept(side)

    def reset(self):
        """rst_n: every AER register back at its reset value, and the new functions of the model wrapped."""
        self.state = [AerState(), AerState()]
        for function in self.env.model.function:
            self.wrap(function)

    def wrap(self, function):
        """Serve the AER registers and the Device Status half of Device Control from this model."""
        index = function.index
        plain_read, plain_write, plain_down_reset = function.cfg_read, function.cfg_write, function.down_reset

        def cfg_read(offset):
            if offset in AER_REGISTERS:
                return self.state[index].registers()[AER_REGISTERS.index(offset)]
            if offset == DEVICE_CONTROL:
                return (plain_read(offset) & 0xFFFF) | (self.state[index].device_status << 16)
            return plain_read(offset)

        def cfg_write(offset, value, be):
            if offset in AER_REGISTERS:
                self.write(index, offset, value, be)
                return
            if offset == DEVICE_CONTROL and be & 0x4:
                self.state[index].device_status &= ~(value >> 16) & 0xF
            plain_write(offset, value, be)

        def down_reset():
            self.state[index].device_status = 0
            plain_down_reset()
        function.cfg_read = cfg_read
        function.cfg_write = cfg_write
        function.down_reset = down_reset

    def intercept(self, side):
        """Take the error messages off the transmit stream before the scoreboard, which does not predict them."""
        index = "ab".index(side.name)
        original = side.tx.on_tlp

        def hook(raw):
            if raw.type & 0x18 == 0x10 and (raw.dws[1] & 0xFF) in KIND_NAMES:
                self.message(index, raw)
                return
            original(raw)
        side.tx.on_tlp = hook

    def message(self, index, raw):
        env = self.env
        code = raw.dws[1] & 0xFF
        fields = T.parse(raw.dws)
        function = env.model.function[index]
        env.check(raw.type == T.TYPE_MSG_RC and raw.fmt == T.FMT_4DW and fields["tc"] == 0 and raw.length == 0,
                  "%s: %s %r is not a 4-DW Msg routed to the root complex with TC 0" % (
                      "ab"[index], KIND_NAMES[code], raw))
        env.check(fields["rid"] == function.rid(), "%s: %s carries requester ID %#06x, expected %#06x" % (
            "ab"[index], KIND_NAMES[code], fields["rid"], function.rid()))
        env.check(not raw.nullify, "%s: %s was nullified" % ("ab"[index], KIND_NAMES[code]))
        self.sent[index][code] += 1
        self.messages[index].append((env.cycle, code))
        env.log.info("side %s sent %s in cycle %d", "ab"[index], KIND_NAMES[code], env.cycle)

    def write(self, index, offset, value, be):
        state = self.state[index]
        mask = sum(0xFF << (8 * i) for i in range(4) if be >> i & 1)
        value &= mask
        if offset == UNCOR_STATUS:
            state.uncor_status &= ~value
        elif offset == COR_STATUS:
            state.cor_status &= ~value
        elif offset == UNCOR_MASK:
            state.uncor_mask = (state.uncor_mask & ~mask) | value
        elif offset == UNCOR_SEVERITY:
            state.severity = (state.severity & ~mask) | value
        elif offset == COR_MASK:
            state.cor_mask = (state.cor_mask & ~mask) | value

    @staticmethod
    def record(state, number, position, header):
        """Set the status bit, and the pointer and header log if it is unmasked. Return whether it is unmasked."""
        bit = 1 << position
        was_set = state.uncor_status & bit
        pointed_clear = not state.uncor_status >> state.pointer & 1
        state.uncor_status |= bit
        if state.uncor_mask & bit:
            return False
        if not was_set and pointed_clear:
            state.pointer = position
            if number in HEADER_EVENTS and header is not None:
                state.header = list(header[:4]) + [0] * (4 - len(header[:4]))
        return True

    def error(self, index, number, header):
        env = self.env
        state = self.state[index]
        function = env.model.function[index]
        if number in AER_COR_BIT:
            bit = 1 << AER_COR_BIT[number]
            state.device_status |= DEVSTA_COR
            state.cor_status |= bit
            if not state.cor_mask & bit and function.devctl & DEVCTL_COR:
                self.raised[index][MSG_COR] += 1
        if number not in AER_UNCOR_BIT:
            return
        position = AER_UNCOR_BIT[number]
        bit = 1 << position
        ur = number == EVT_UR
        if ur:
            state.device_status |= DEVSTA_UR
        nonposted = number in (EVT_UR, EVT_CA) and header is not None and T.fc_class(header[0]) != T.P
        if nonposted and not state.severity & bit:
            # Advisory Non-Fatal Error: reported as correctable, and only that while its mask is set
            state.device_status |= DEVSTA_COR
            state.cor_status |= ADVISORY_BIT
            if state.cor_mask & ADVISORY_BIT:
                return
            self.record(state, number, position, header)
            if function.devctl & DEVCTL_COR and (not ur or function.devctl & DEVCTL_URRE):
                self.raised[index][MSG_COR] += 1
            return
        state.device_status |= DEVSTA_FATAL if state.severity & bit else DEVSTA_NONFATAL
        if not self.record(state, number, position, header):
            return
        fatal = state.severity & bit
        enable = DEVCTL_FATAL if fatal else DEVCTL_NONFATAL
        if number == EVT_UR and not function.devctl & DEVCTL_URRE:
            enable = 0
        if function.devctl & enable or function.command & CMD_SERR:
            self.uncorrectable_message(index, fatal)

    def uncorrectable_message(self, index, fatal):
        """Raise ERR_FATAL or ERR_NONFATAL. Under SERR# Enable the function also sets Signaled System Error."""
        function = self.env.model.function[index]
        self.raised[index][MSG_FATAL if fatal else MSG_NONFATAL] += 1
        if function.command & CMD_SERR:
            function.status_err |= STATUS_SIGNALED_SYSTEM_ERROR

    def expect_messages(self, index, raised_before, sent_before, what):
        """Each kind raised at least once is sent at least once, merged at most into one per error, else never."""
        env = self.env
        for code, name in KIND_NAMES.items():
            raised = self.raised[index][code] - raised_before[code]
            sent = self.sent[index][code] - sent_before[code]
            env.log.info("%s: side %s raised %d %s, sent %d", what, "ab"[index], raised, name, sent)
            if raised:
                env.check(1 <= sent <= raised, "%s: side %s sent %d %s for %d errors" % (
                    what, "ab"[index], sent, name, raised))
            else:
                env.check(sent == 0, "%s: side %s sent %d %s, expected none" % (what, "ab"[index], sent, name))

    def snapshot(self, index):
        return collections.Counter(self.raised[index]), collections.Counter(self.sent[index])


async def check_aer(env, aer, index, what):
    """Read every AER register of a function and compare it with the AER model."""
    want = aer.state[index].registers()
    for offset, name, value in zip(AER_REGISTERS, REGISTER_NAMES, want):
        seen = await config_read(env, index, offset)
        env.check(seen == value, "%s: side %s AER %s reads %#010x, expected %#010x" % (
            what, "ab"[index], name, seen, value))


async def clear_aer(env, index):
    await config_write(env, index, UNCOR_STATUS, 0xFFFFFFFF)
    await config_write(env, index, COR_STATUS, 0xFFFFFFFF)


# Error stimulus on side a

def malformed(env):
    return env.a.inject(T.mem_write(BAR2_BASE[0] + 0x1000, bytes(512), rid=0x0100))


def unsupported(env):
    return env.a.inject(T.mem_write(0x7F00_0000, bytes(range(16)), rid=0x0100))


def completer_abort(env):
    return env.a.inject(T.mem_write(BAR2_BASE[0] + 0x2000, bytes(range(16)), rid=STRANGER))


def poisoned(env):
    return env.a.inject(T.mem_write(BAR2_BASE[0] + 0x3000, bytes(range(64)), rid=0x0100, ep=1))


def unexpected(env):
    rid = env.model.function[0].rid()
    return env.a.inject(T.completion(0x0500, T.CPL_SC, rid, 0x3F, 4, 0, data=[0x12345678]))


def read_miss(env):
    read_miss.tag = (read_miss.tag + 1) % 0x100
    return env.a.inject(T.mem_read(0x7F00_0000, 64, rid=0x0100, tag=read_miss.tag))


read_miss.tag = 0


def read_stranger(env):
    read_stranger.tag = (read_stranger.tag + 1) % 0x100
    return env.a.inject(T.mem_read(BAR2_BASE[0] + 0x2000, 64, rid=STRANGER, tag=read_stranger.tag))


read_stranger.tag = 0x80


def bar0_wrong_size(env):
    return env.a.inject(T.mem_write(bar0(env, 0) + 0x500, b"\x33" * 12, rid=0x0100))


ADVISORY_ERRORS = (("read missing every window", read_miss, True, False),
                   ("read from a requester off the allow list", read_stranger, False, False),
                   ("BAR0 write of 3 DW", bar0_wrong_size, False, True))

SIMPLE_ERRORS = (("malformed TLP", malformed, 18), ("unsupported request", unsupported, 20),
                 ("completer abort", completer_abort, 15), ("poisoned TLP", poisoned, 12),
                 ("unexpected completion", unexpected, 16))


async def completion_timeout(env, timeout_us=10):
    """A read from b toward a silent host a: the timeout is reported by function a."""
    peer = HeldPeer(env, env.a)
    completion_timeout.reads += 1
    read = env.b.inject(T.mem_read(BAR2_BASE[1] + 0x4000 + 0x40 * completion_timeout.reads, 64, rid=0x0100,
                                   tag=0x100 + completion_timeout.reads))
    await env.wait_for(lambda: peer.held, 400, "the sub-request on a")
    await env.cycles(timeout_us * CYCLES_PER_US + ANSWER_SLACK_CYCLES + 200)
    peer.stop()
    await env.quiesce()
    return read


completion_timeout.reads = 0


async def buffer_error(env, bits):
    """One or two flipped bits in every ring line while a write from a waits for credits on b."""
    rams = find_ring_rams(env)
    hold = env.b.tx
    hold.mode[0] = "starve"
    hold.release(0)
    hold.limit[0] = hold.consumed[0]
    write = env.a.inject(T.mem_write(BAR2_BASE[0] + 0x5000 + 0x100 * bits, bytes(range(256)), rid=0x0100))
    await env.wait_for(lambda: write.done_cycle is not None, 400, "the write to enter")
    await env.cycles(20)
    # Every line is corrupted, so a line read after the header left may also nullify the write
    if bits == 2:
        env.scoreboard.posted[1][0].expect_poison = True
        env.scoreboard.posted[1][0].allow_nullify = True
    await inject_all_lines(env, rams["a2b"], bits=bits)
    hold.limit[0] = (hold.consumed[0] + env.b.tx_fc_init[0]) % 256
    hold.mode[0] = "free"
    await env.quiesce()
    event = EVT_ECC_UNCOR if bits == 2 else EVT_ECC_COR
    value, _ = await read_raw(env, 0x0280 + 4 * event)
    env.check(value > env.model.counters[0][event], "side a counted no buffer error for %d flipped bits" % bits)
    for number in range(value - env.model.counters[0][event]):
        env.model.event(0, event)


async def aer_setup(env, timeout_us=10):
    await bring_up(env, mps=(1, 1))
    for index in range(2):
        await set_device_control(env, index, mps=256, mrrs=512)
    await program_timeouts(env, timeout_us=timeout_us, quarantine_us=20)
    await env.quiesce()
    return AerModel(env)


async def set_reporting(env, index, devctl_bits, serr):
    function = env.model.function[index]
    value = (function.devctl & ~0xF) | devctl_bits
    await config_write(env, index, CAP_EXP + 0x08, value & 0xFFFF)
    command = function.command
    command = (command | CMD_SERR) if serr else (command & ~CMD_SERR)
    await config_write(env, index, 0x04, command)
    env.log.info("side %s: Device Control error enables %s, SERR# Enable %d", "ab"[index], bin(devctl_bits), serr)


async def one_error(env, aer, name, make, index=0, clear=True):
    if clear:
        await clear_aer(env, index)
    raised, sent = aer.snapshot(index)
    env.log.info("error: %s", name)
    make(env)
    await env.quiesce()
    await env.cycles(100)
    await check_aer(env, aer, index, name)
    aer.expect_messages(index, raised, sent, name)


# Tests

@cocotb.test()
async def test_aer_status(dut):
    """Each error sets its status bit, the First Error Pointer and the header log, with no message by default."""
    env = Env(dut, watchdog=150000)
    aer = await aer_setup(env)
    await check_aer(env, aer, 0, "after enumeration")

    for name, make, position in SIMPLE_ERRORS:
        await one_error(env, aer, name, make)
        env.check(aer.state[0].pointer == position, "model: %s does not point at bit %d" % (name, position))

    env.log.info("error: completion timeout")
    await clear_aer(env, 0)
    raised, sent = aer.snapshot(0)
    await completion_timeout(env)
    await check_aer(env, aer, 0, "completion timeout")
    aer.expect_messages(0, raised, sent, "completion timeout")

    env.log.info("error: receiver overflow")
    await clear_aer(env, 0)
    raised, sent = aer.snapshot(0)
    await receiver_overflow(env)
    await check_aer(env, aer, 0, "receiver overflow")
    aer.expect_messages(0, raised, sent, "receiver overflow")

    # Two errors in a row: the pointer stays on the first while its status bit is set
    env.log.info("first error pointer with two errors")
    await clear_aer(env, 0)
    unsupported(env)
    await env.quiesce()
    completer_abort(env)
    await env.quiesce()
    await check_aer(env, aer, 0, "unsupported request then completer abort")
    env.check(aer.state[0].pointer == 20, "model: pointer moved off the first error")

    # Clearing the pointed bit lets the next error move the pointer and the log
    await config_write(env, 0, UNCOR_STATUS, 1 << 20)
    malformed(env)
    await env.quiesce()
    await check_aer(env, aer, 0, "malformed TLP after clearing the unsupported request")
    await finish(env)


@cocotb.test()
async def test_aer_internal_errors(dut):
    """Buffer errors set Uncorrectable and Corrected Internal Error, masked by default and reported once unmasked."""
    env = Env(dut, watchdog=150000)
    aer = await aer_setup(env)
    await set_reporting(env, 0, DEVCTL_COR | DEVCTL_NONFATAL | DEVCTL_FATAL, serr=False)

    for bits, what in ((1, "corrected buffer error"), (2, "uncorrectable buffer error")):
        await clear_aer(env, 0)
        raised, sent = aer.snapshot(0)
        await buffer_error(env, bits)
        await env.cycles(100)
        await check_aer(env, aer, 0, "%s, masked" % what)
        aer.expect_messages(0, raised, sent, "%s, masked" % what)

    env.log.info("unmasking Uncorrectable and Corrected Internal Error")
    await config_write(env, 0, UNCOR_MASK, 0)
    await config_write(env, 0, COR_MASK, 1 << 13)
    await check_aer(env, aer, 0, "after unmasking")
    for bits, what in ((1, "corrected buffer error"), (2, "uncorrectable buffer error")):
        await clear_aer(env, 0)
        raised, sent = aer.snapshot(0)
        await buffer_error(env, bits)
        await env.cycles(100)
        await check_aer(env, aer, 0, "%s, unmasked" % what)
        aer.expect_messages(0, raised, sent, "%s, unmasked" % what)
    env.check(aer.sent[0][MSG_COR] and aer.sent[0][MSG_FATAL], "no ERR_COR or ERR_FATAL for the unmasked errors")

    # SERR# Enable covers the uncorrectable messages only
    await set_reporting(env, 0, 0, serr=True)
    for bits, what in ((1, "corrected buffer error"), (2, "uncorrectable buffer error")):
        await clear_aer(env, 0)
        raised, sent = aer.snapshot(0)
        await buffer_error(env, bits)
        await env.cycles(100)
        await check_aer(env, aer, 0, "%s with SERR# Enable only" % what)
        aer.expect_messages(0, raised, sent, "%s with SERR# Enable only" % what)
    await finish(env)


@cocotb.test()
async def test_aer_messages(dut):
    """ERR_NONFATAL and ERR_FATAL under each reporting enable and SERR#, severity and mask changes."""
    env = Env(dut, watchdog=200000)
    aer = await aer_setup(env)
    settings = ((0, False, "no enables"), (DEVCTL_NONFATAL, False, "Non-Fatal Reporting Enable"),
                (DEVCTL_NONFATAL | DEVCTL_URRE, False, "Non-Fatal and Unsupported Request Reporting Enable"),
                (DEVCTL_FATAL, False, "Fatal Reporting Enable"), (DEVCTL_COR, False, "Correctable Reporting Enable"),
                (0, True, "SERR# Enable"), (DEVCTL_NONFATAL | DEVCTL_FATAL, True, "all enables"))
    for bits, serr, what in settings:
        await set_reporting(env, 0, bits, serr)
        for name, make, position in SIMPLE_ERRORS:
            await one_error(env, aer, "%s with %s" % (name, what), make)

    env.log.info("Unsupported Request made fatal, then masked")
    await set_reporting(env, 0, DEVCTL_NONFATAL | DEVCTL_FATAL | DEVCTL_URRE, serr=False)
    await config_write(env, 0, UNCOR_SEVERITY, SEVERITY_RESET | (1 << 20))
    await one_error(env, aer, "unsupported request with fatal severity", unsupported)
    env.check(aer.raised[0][MSG_FATAL], "model: the fatal unsupported request raised no ERR_FATAL")
    await config_write(env, 0, UNCOR_MASK, UNCOR_MASK_RESET | (1 << 20))
    await one_error(env, aer, "masked unsupported request", unsupported)
    pointer = aer.state[0].pointer
    await one_error(env, aer, "masked unsupported request, status not cleared", unsupported, clear=False)
    env.check(aer.state[0].pointer == pointer, "model: a masked error moved the pointer")

    env.log.info("completion timeout with Non-Fatal Reporting Enable")
    await set_reporting(env, 0, DEVCTL_NONFATAL, serr=False)
    await clear_aer(env, 0)
    raised, sent = aer.snapshot(0)
    await completion_timeout(env)
    await check_aer(env, aer, 0, "completion timeout")
    aer.expect_messages(0, raised, sent, "completion timeout")
    await finish(env)


async def device_status(env, index):
    return (await config_read(env, index, DEVICE_CONTROL)) >> 16 & 0xF


async def clear_device_status(env, index):
    function = env.model.function[index]
    await config_write(env, index, DEVICE_CONTROL, (0xF << 16) | (function.devctl & 0xFFFF))
    await config_write(env, index, 0x04, (1 << 27) | function.command)


@cocotb.test()
async def test_aer_ur_ca_reporting(dut):
    """UR and CA of reads are advisory, BAR0 writes of a wrong size are completer aborts, under URRE."""
    env = Env(dut, watchdog=200000)
    aer = await aer_setup(env)
    every = DEVCTL_COR | DEVCTL_NONFATAL | DEVCTL_FATAL
    phases = (("reset masks", COR_MASK_RESET, every | DEVCTL_URRE, False),
              ("Advisory Non-Fatal unmasked", 1 << 14, every | DEVCTL_URRE, False),
              ("Advisory Non-Fatal unmasked, URRE clear", 1 << 14, every, False),
              ("Advisory Non-Fatal unmasked, SERR# only", 1 << 14, 0, True))
    for phase, cor_mask, devctl_bits, serr in phases:
        env.log.info("phase: %s", phase)
        await set_reporting(env, 0, devctl_bits, serr)
        await config_write(env, 0, COR_MASK, cor_mask)
        for name, make, ur, posted in ADVISORY_ERRORS:
            what = "%s, %s" % (name, phase)
            await clear_device_status(env, 0)
            await one_error(env, aer, what, make)
            # Device Status and Signaled Target Abort, straight from the rules
            expected = DEVSTA_NONFATAL if posted else DEVSTA_COR
            if ur:
                expected |= DEVSTA_UR
            seen = await device_status(env, 0)
            env.check(seen == expected, "%s: Device Status error bits %#x, expected %#x" % (what, seen, expected))
            status = await config_read(env, 0, 0x04)
            env.check((status >> 27 & 1) == (not ur), "%s: Signaled Target Abort %d" % (what, status >> 27 & 1))
            if phase == "reset masks" and not posted:
                env.check(not aer.state[0].uncor_status, "model: advisory error with its mask set set a status bit")

    env.log.info("Unsupported Request made fatal is reported as ERR_FATAL, not advisory")
    await set_reporting(env, 0, DEVCTL_FATAL | DEVCTL_URRE, serr=False)
    await config_write(env, 0, UNCOR_SEVERITY, SEVERITY_RESET | (1 << 20))
    raised, _ = aer.snapshot(0)
    await one_error(env, aer, "read missing every window with fatal severity", read_miss)
    env.check(aer.raised[0][MSG_FATAL] > raised[MSG_FATAL], "model: the fatal read miss raised no ERR_FATAL")
    await config_write(env, 0, UNCOR_SEVERITY, SEVERITY_RESET)
    await finish(env)


@cocotb.test()
async def test_aer_sticky(dut):
    """AER status, masks, severities, pointer and log survive a link-down and a hot reset, and clear only by RW1C."""
    env = Env(dut, watchdog=200000)
    aer = await aer_setup(env)
    await config_write(env, 0, UNCOR_MASK, UNCOR_MASK_RESET | (1 << 12))
    await config_write(env, 0, UNCOR_SEVERITY, SEVERITY_RESET | (1 << 15))
    malformed(env)
    await env.quiesce()
    completer_abort(env)
    poisoned(env)
    await env.quiesce()
    await check_aer(env, aer, 0, "before the link events")

    # Writes of zero change nothing
    for offset in (UNCOR_STATUS, COR_STATUS):
        await config_write(env, 0, offset, 0)
    await check_aer(env, aer, 0, "after writing zero to the status registers")

    for hot in (False, True):
        what = "hot reset" if hot else "link-down"
        await take_down(env, 0, hot)
        await env.cycles(200)
        await relink(env, 0, mps=256, mrrs=512)
        await check_aer(env, aer, 0, "after a %s" % what)
        env.check(aer.state[0].uncor_status & (1 << 18), "model: sticky status lost")

    # Only a write of 1 or rst_n clears them
    await config_write(env, 0, UNCOR_STATUS, 1 << 18)
    await check_aer(env, aer, 0, "after clearing Malformed TLP")
    await read_counters(env)
    env.log.info("rst_n with the AER registers of side a not at their reset values")
    await env.next_cycle()
    await env.reset()
    aer.reset()
    await program_ids(env)
    await env.link_up()
    for side in (env.a, env.b):
        await side.rc.enumerate(timeout=20, timeout_unit="us")
        device = side.rc.find_device(DEVICE)
        await device.enable_device()
        await device.set_master()
    await check_aer(env, aer, 0, "after rst_n")
    await finish(env)


async def receiver_overflow(env):
    """One posted write beyond the partner's header credits while b withholds posted credits."""
    from test_posted_cases import send_beyond_credits, partner_held
    hold = env.b.tx
    hold.mode[0] = "starve"
    hold.release(0)
    hold.limit[0] = hold.consumed[0]
    writes = []
    while partner_held(env.a)[0] > 0:
        writes.append(env.a.inject(T.mem_write(BAR2_BASE[0] + 0x8000 + 0x40 * len(writes), bytes(range(8)),
                                               rid=0x0100)))
        await env.wait_for(lambda: writes[-1].done_cycle is not None, 400, "write %d to enter" % len(writes))
    env.log.info("%d writes spent the partner's header credits", len(writes))
    await send_beyond_credits(env, T.mem_write(BAR2_BASE[0] + 0x9000, bytes(range(8)), rid=0x0100))
    hold.limit[0] = (hold.consumed[0] + env.b.tx_fc_init[0]) % 256
    hold.mode[0] = "free"
    await env.quiesce()
