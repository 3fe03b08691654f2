# Advisory errors, Unsupported Request Reporting Enable and BAR0 writes of a wrong size

import cocotb

from tb import tlp as T
from tb.bringup import (bar0, bring_up, config_read, config_write, finish, read_counters, set_device_control,
                        BAR2_BASE)
from tb.contain import program_timeouts
from tb.env import Env
from tb.model import (AER_COR_BIT, AER_UNCOR_BIT, CAP_EXP, EVT_BAR0_DROP, EVT_CA, EVT_UR,
                      STATUS_SIGNALED_SYSTEM_ERROR as SIGNALED_SYSTEM_ERROR)
from test_aer import (check_aer, clear_aer, AerModel, COR_MASK, COR_MASK_RESET, DEVCTL_COR, DEVCTL_FATAL,
                      DEVCTL_NONFATAL, KIND_NAMES, MSG_COR, MSG_FATAL, MSG_NONFATAL, STRANGER, UNCOR_MASK,
                      UNCOR_MASK_RESET, UNCOR_SEVERITY, SEVERITY_RESET, CMD_SERR)

DEVCTL_URRE = 1 << 3
DEVICE_CONTROL = CAP_EXP + 0x08
STATUS_COMMAND = 0x04

# Device Status bits, in the upper half of the Device Control DW
DEVSTA_COR, DEVSTA_NONFATAL, DEVSTA_FATAL, DEVSTA_UR = 1, 2, 4, 8
SIGNALED_TARGET_ABORT = 1 << 11
ADVISORY = 1 << 13
UR_BIT, CA_BIT = 20, 15
RAW_TAG = 0xA0
MISS_ADDRESS = 0x7F00_0000


class AdvisoryAerModel(AerModel):
    """AER model with advisory UR and CA, Unsupported Request Reporting Enable, Device Status and Signaled
    Target Abort, and the BAR0 write of a wrong size reported as a completer abort."""

    def __init__(self, env):
        self.device_status = [0, 0]
        self.target_abort = [False, False]
        super().__init__(env)

    def wrap(self, function):
        super().wrap(function)
        index = function.index
        plain_read, plain_write = function.cfg_read, function.cfg_write

        def cfg_read(offset):
            value = plain_read(offset)
            if offset == DEVICE_CONTROL:
                return (value & 0xFFFF) | (self.device_status[index] << 16)
            if offset == STATUS_COMMAND:
                value &= ~(SIGNALED_TARGET_ABORT << 16)
                return value | ((SIGNALED_TARGET_ABORT << 16) if self.target_abort[index] else 0)
            return value

        def cfg_write(offset, value, be):
            if offset == DEVICE_CONTROL and be & 0x4:
                self.device_status[index] &= ~((value >> 16) & 0xF)
            if offset == STATUS_COMMAND and be & 0x8 and value >> 16 & SIGNALED_TARGET_ABORT:
                self.target_abort[index] = False
            plain_write(offset, value, be)
        function.cfg_read = cfg_read
        function.cfg_write = cfg_write

    def error(self, index, number, header):
        state = self.state[index]
        function = self.env.model.function[index]
        if number not in (EVT_UR, EVT_CA, EVT_BAR0_DROP):
            # Device Status takes every other error, masked or not
            if number in AER_COR_BIT:
                self.device_status[index] |= DEVSTA_COR
            elif number in AER_UNCOR_BIT:
                fatal = state.severity >> AER_UNCOR_BIT[number] & 1
                self.device_status[index] |= DEVSTA_FATAL if fatal else DEVSTA_NONFATAL
            super().error(index, number, header)
            return

        unsupported = number == EVT_UR
        position = UR_BIT if unsupported else CA_BIT
        bit = 1 << position
        posted = T.fc_class(header[0]) == T.P
        advisory = not posted and not state.severity & bit
        if unsupported:
            self.device_status[index] |= DEVSTA_UR
        else:
            self.target_abort[index] = True
        self.env.cover["%s %s" % ("advisory" if advisory else "plain", "UR" if unsupported else "CA")] += 1

        if advisory:
            self.device_status[index] |= DEVSTA_COR
            state.cor_status |= ADVISORY
            if state.cor_mask & ADVISORY:
                return
            self.set_uncorrectable(state, position, header)
            if function.devctl & DEVCTL_COR and (not unsupported or function.devctl & DEVCTL_URRE):
                self.raised[index][MSG_COR] += 1
            return

        fatal = state.severity & bit
        self.device_status[index] |= DEVSTA_FATAL if fatal else DEVSTA_NONFATAL
        self.set_uncorrectable(state, position, header)
        if state.uncor_mask & bit:
            return
        enable = function.devctl & (DEVCTL_FATAL if fatal else DEVCTL_NONFATAL)
        if unsupported:
            enable = enable and function.devctl & DEVCTL_URRE
        if enable or function.command & CMD_SERR:
            self.uncorrectable_message(index, bool(fatal))

    @staticmethod
    def set_uncorrectable(state, position, header):
        """Set the status bit, and move the First Error Pointer and header log while the bit is unmasked."""
        bit = 1 << position
        was_set = state.uncor_status & bit
        pointed_clear = not state.uncor_status >> state.pointer & 1
        state.uncor_status |= bit
        if state.uncor_mask & bit or was_set or not pointed_clear:
            return
        state.pointer = position
        state.header = list(header[:4]) + [0] * (4 - len(header[:4]))


async def gaps_setup(env):
    await bring_up(env, mps=(1, 1))
    for index in range(2):
        await set_device_control(env, index, mps=256, mrrs=512)
    await program_timeouts(env, timeout_us=10, quarantine_us=20)
    await env.quiesce()
    return AdvisoryAerModel(env)


async def set_enables(env, index, devctl_bits, serr):
    """Error reporting enables of Device Control (Unsupported Request Reporting Enable included) and SERR#."""
    function = env.model.function[index]
    value = (function.devctl & ~0xF) | devctl_bits
    await config_write(env, index, DEVICE_CONTROL, value & 0xFFFF)
    command = function.command
    command = (command | CMD_SERR) if serr else (command & ~CMD_SERR)
    await config_write(env, index, STATUS_COMMAND, command)
    names = [name for flag, name in ((DEVCTL_COR, "correctable"), (DEVCTL_NONFATAL, "non-fatal"),
                                     (DEVCTL_FATAL, "fatal"), (DEVCTL_URRE, "UR")) if devctl_bits & flag]
    env.log.info("side %s: reporting enables %s, SERR# Enable %d", "ab"[index], ", ".join(names) or "none", serr)


async def set_masks(env, index, uncor_mask=UNCOR_MASK_RESET, cor_mask=COR_MASK_RESET, severity=SEVERITY_RESET):
    await config_write(env, index, UNCOR_MASK, uncor_mask)
    await config_write(env, index, COR_MASK, cor_mask)
    await config_write(env, index, UNCOR_SEVERITY, severity)


async def clear_status(env, aer, index):
    """Clear the AER status, Device Status and Signaled Target Abort of a function."""
    await clear_aer(env, index)
    function = env.model.function[index]
    await config_write(env, index, DEVICE_CONTROL, (0xF << 16) | (function.devctl & 0xFFFF))
    await config_write(env, index, STATUS_COMMAND, ((SIGNALED_TARGET_ABORT | SIGNALED_SYSTEM_ERROR) << 16) |
                       function.command)


async def check_status(env, aer, index, what):
    """AER registers, Device Status and the Status register against the model."""
    await check_aer(env, aer, index, what)
    name = "ab"[index]
    seen = await config_read(env, index, DEVICE_CONTROL)
    want = env.model.function[index].cfg_read(DEVICE_CONTROL)
    env.check(seen >> 16 & 0xF == want >> 16 & 0xF, "%s: side %s Device Status error bits %#x, expected %#x" % (
        what, name, seen >> 16 & 0xF, want >> 16 & 0xF))
    env.check(seen & 0xFFFF == want & 0xFFFF, "%s: side %s Device Control %#06x, expected %#06x" % (
        what, name, seen & 0xFFFF, want & 0xFFFF))
    seen = await config_read(env, index, STATUS_COMMAND)
    env.check(bool(seen >> 16 & SIGNALED_TARGET_ABORT) == aer.target_abort[index],
              "%s: side %s Signaled Target Abort %d, expected %d" % (what, name, seen >> 27 & 1,
                                                                     aer.target_abort[index]))
    want = bool(env.model.function[index].status_err & SIGNALED_SYSTEM_ERROR)
    env.check(bool(seen >> 16 & SIGNALED_SYSTEM_ERROR) == want, "%s: side %s Signaled System Error %d, expected %d" % (
        what, name, seen >> 30 & 1, want))
    return seen


async def one_case(env, aer, index, what, make, clear=True):
    """Send one request from side index, then check every register and the messages it caused."""
    if clear:
        await clear_status(env, aer, index)
    raised, sent = aer.snapshot(index)
    env.log.info("side %s: %s", "ab"[index], what)
    make(env, index)
    await env.quiesce()
    await env.cycles(100)
    await check_status(env, aer, index, what)
    aer.expect_messages(index, raised, sent, what)
    return {code: aer.sent[index][code] - sent[code] for code in KIND_NAMES}


# Requests from side index

def side_of(env, index):
    return (env.a, env.b)[index]


def read_miss(env, index):
    """Memory read that misses every BAR: an advisory UR."""
    return side_of(env, index).inject(T.mem_read(MISS_ADDRESS, 16, rid=0x0100, tag=RAW_TAG))


def read_not_allowed(env, index):
    """Memory read through BAR2 from a requester off the allow list: an advisory CA."""
    return side_of(env, index).inject(T.mem_read(BAR2_BASE[index] + 0x2000, 16, rid=STRANGER, tag=RAW_TAG + 1))


def config_other_function(env, index):
    """Configuration read of function 1: an advisory UR."""
    function = env.model.function[index]
    header = [T.dw0(T.FMT_3DW, T.TYPE_CFG0, 1), (0x0100 << 16) | ((RAW_TAG + 2) << 8) | 0xF,
              (function.bus << 24) | (function.dev << 19) | (1 << 16)]
    return side_of(env, index).inject(T.RawTlp(header))


def bar0_read_wrong_size(env, index):
    """BAR0 read of 3 DW: an advisory CA."""
    return side_of(env, index).inject(T.mem_read(bar0(env, index) + 0x500, 12, rid=0x0100, tag=RAW_TAG + 3))


def write_miss(env, index):
    """Memory write that misses every BAR: a UR of a posted request."""
    return side_of(env, index).inject(T.mem_write(MISS_ADDRESS, bytes(range(16)), rid=0x0100))


def write_not_allowed(env, index):
    """Memory write through BAR2 from a requester off the allow list: a CA of a posted request."""
    return side_of(env, index).inject(T.mem_write(BAR2_BASE[index] + 0x2000, bytes(range(16)), rid=STRANGER))


def bar0_write_three(env, index):
    """BAR0 write of 3 DW into the scratchpads."""
    return side_of(env, index).inject(T.mem_write(bar0(env, index) + 0x500, b"\x5a" * 12, rid=0x0100))


def bar0_write_misaligned(env, index):
    """BAR0 write of 2 DW that is not QW aligned."""
    return side_of(env, index).inject(T.mem_write(bar0(env, index) + 0x504, b"\xa5" * 8, rid=0x0100))


ADVISORY_REQUESTS = (("memory read miss (UR)", read_miss), ("memory read off the allow list (CA)", read_not_allowed),
                     ("configuration read of function 1 (UR)", config_other_function),
                     ("BAR0 read of 3 DW (CA)", bar0_read_wrong_size))
POSTED_REQUESTS = (("memory write miss (UR)", write_miss), ("memory write off the allow list (CA)", write_not_allowed))


async def advisory_side(env, aer, index):
    name = "ab"[index]
    unmasked = COR_MASK_RESET & ~ADVISORY

    env.log.info("side %s: advisory errors with the reset masks and no enables", name)
    for what, make in ADVISORY_REQUESTS:
        await one_case(env, aer, index, what, make)
        state = aer.state[index]
        env.check(state.cor_status == ADVISORY and not state.uncor_status,
                  "model: %s with Advisory Non-Fatal masked sets %#x / %#x" % (what, state.cor_status,
                                                                               state.uncor_status))

    env.log.info("side %s: Advisory Non-Fatal unmasked, Correctable Reporting Enable only", name)
    await set_masks(env, index, cor_mask=unmasked)
    await set_enables(env, index, DEVCTL_COR, serr=False)
    sent = await one_case(env, aer, index, "memory read miss (UR) without UR Reporting Enable", read_miss)
    env.check(not sent[MSG_COR], "model: an advisory UR raised ERR_COR without UR Reporting Enable")
    sent = await one_case(env, aer, index, "memory read off the allow list (CA)", read_not_allowed)
    env.check(sent[MSG_COR] == 1, "side %s: an unmasked advisory CA sent %d ERR_COR" % (name, sent[MSG_COR]))

    env.log.info("side %s: Correctable and UR Reporting Enable", name)
    await set_enables(env, index, DEVCTL_COR | DEVCTL_URRE, serr=False)
    for what, make in ADVISORY_REQUESTS:
        sent = await one_case(env, aer, index, what, make)
        env.check(sent[MSG_COR] == 1, "side %s: %s sent %d ERR_COR" % (name, what, sent[MSG_COR]))

    env.log.info("side %s: UR and CA masked, Advisory Non-Fatal unmasked", name)
    await set_masks(env, index, uncor_mask=UNCOR_MASK_RESET | (1 << UR_BIT) | (1 << CA_BIT), cor_mask=unmasked)
    for what, make in ADVISORY_REQUESTS[:2]:
        await one_case(env, aer, index, "%s, masked" % what, make)

    env.log.info("side %s: SERR# and the uncorrectable enables never carry an advisory error", name)
    await set_masks(env, index, cor_mask=unmasked)
    await set_enables(env, index, DEVCTL_NONFATAL | DEVCTL_FATAL | DEVCTL_URRE, serr=True)
    for what, make in ADVISORY_REQUESTS:
        sent = await one_case(env, aer, index, what, make)
        env.check(not any(sent.values()), "side %s: %s sent %s" % (name, what, sent))

    env.log.info("side %s: posted UR and CA are never advisory", name)
    await set_enables(env, index, DEVCTL_COR | DEVCTL_NONFATAL | DEVCTL_URRE, serr=False)
    for what, make in POSTED_REQUESTS:
        sent = await one_case(env, aer, index, what, make)
        env.check(sent[MSG_NONFATAL] == 1 and not sent[MSG_COR], "side %s: %s sent %s" % (name, what, sent))

    env.log.info("side %s: UR and CA with their severity set are not advisory", name)
    await set_masks(env, index, cor_mask=unmasked, severity=SEVERITY_RESET | (1 << UR_BIT) | (1 << CA_BIT))
    await set_enables(env, index, DEVCTL_COR | DEVCTL_FATAL | DEVCTL_URRE, serr=False)
    for what, make in ADVISORY_REQUESTS[:2]:
        sent = await one_case(env, aer, index, "%s, fatal severity" % what, make)
        env.check(sent[MSG_FATAL] == 1 and not sent[MSG_COR], "side %s: %s with fatal severity sent %s" % (
            name, what, sent))

    # Back to reset values for the other side's turn
    await set_masks(env, index)
    await set_enables(env, index, 0, serr=False)
    await clear_status(env, aer, index)


async def ur_reporting_side(env, aer, index):
    name = "ab"[index]
    value = await config_read(env, index, DEVICE_CONTROL)
    env.check(not value & DEVCTL_URRE, "side %s: UR Reporting Enable reads %d after enumeration, expected 0" % (
        name, value >> 3 & 1))
    await set_enables(env, index, DEVCTL_URRE, serr=False)
    value = await config_read(env, index, DEVICE_CONTROL)
    env.check(value & DEVCTL_URRE, "side %s: UR Reporting Enable does not hold a written 1" % name)

    # Each posted UR setting: enables, SERR#, expected ERR_NONFATAL count
    settings = ((DEVCTL_NONFATAL, False, 0), (DEVCTL_URRE, False, 0), (DEVCTL_NONFATAL | DEVCTL_URRE, False, 1),
                (0, True, 1), (DEVCTL_URRE, True, 1))
    for bits, serr, want in settings:
        await set_enables(env, index, bits, serr)
        sent = await one_case(env, aer, index, "memory write miss (UR)", write_miss)
        env.check(sent[MSG_NONFATAL] == want, "side %s: posted UR with enables %#x and SERR# %d sent %d "
                  "ERR_NONFATAL, expected %d" % (name, bits, serr, sent[MSG_NONFATAL], want))

    env.log.info("side %s: UR Reporting Enable plays no part for a CA", name)
    await set_enables(env, index, DEVCTL_NONFATAL, serr=False)
    sent = await one_case(env, aer, index, "memory write off the allow list (CA)", write_not_allowed)
    env.check(sent[MSG_NONFATAL] == 1, "side %s: posted CA sent %d ERR_NONFATAL" % (name, sent[MSG_NONFATAL]))

    env.log.info("side %s: a fatal UR needs UR Reporting Enable too", name)
    await set_masks(env, index, severity=SEVERITY_RESET | (1 << UR_BIT))
    for bits, want in ((DEVCTL_FATAL, 0), (DEVCTL_FATAL | DEVCTL_URRE, 1)):
        await set_enables(env, index, bits, serr=False)
        sent = await one_case(env, aer, index, "memory write miss (UR), fatal severity", write_miss)
        env.check(sent[MSG_FATAL] == want, "side %s: fatal UR with enables %#x sent %d ERR_FATAL, expected %d" % (
            name, bits, sent[MSG_FATAL], want))

    env.log.info("side %s: an advisory UR needs UR Reporting Enable for ERR_COR", name)
    await set_masks(env, index, cor_mask=COR_MASK_RESET & ~ADVISORY)
    for bits, want in ((DEVCTL_COR, 0), (DEVCTL_COR | DEVCTL_URRE, 1)):
        await set_enables(env, index, bits, serr=False)
        sent = await one_case(env, aer, index, "memory read miss (UR), advisory", read_miss)
        env.check(sent[MSG_COR] == want, "side %s: advisory UR with enables %#x sent %d ERR_COR, expected %d" % (
            name, bits, sent[MSG_COR], want))

    # Device Status keeps Unsupported Request Detected until it is written with 1
    await one_case(env, aer, index, "memory write miss (UR), status kept", write_miss)
    await set_masks(env, index)
    await set_enables(env, index, 0, serr=False)
    await clear_status(env, aer, index)
    await check_status(env, aer, index, "after clearing Device Status")


async def bar0_write_side(env, aer, index):
    name = "ab"[index]
    cases = (("BAR0 write of 3 DW", bar0_write_three), ("BAR0 write of a misaligned QW", bar0_write_misaligned))

    env.log.info("side %s: BAR0 writes of a wrong size with the reset masks", name)
    for what, make in cases:
        await one_case(env, aer, index, what, make)
        state = aer.state[index]
        env.check(state.uncor_status == 1 << CA_BIT and state.pointer == CA_BIT,
                  "model: %s gives status %#x pointer %d" % (what, state.uncor_status, state.pointer))
    await read_counters(env)

    env.log.info("side %s: never advisory, reported as ERR_NONFATAL", name)
    await set_masks(env, index, cor_mask=COR_MASK_RESET & ~ADVISORY)
    await set_enables(env, index, DEVCTL_COR | DEVCTL_NONFATAL, serr=False)
    for what, make in cases:
        sent = await one_case(env, aer, index, what, make)
        env.check(sent[MSG_NONFATAL] == 1 and not sent[MSG_COR], "side %s: %s sent %s" % (name, what, sent))
        env.check(not aer.state[index].cor_status & ADVISORY, "model: %s set Advisory Non-Fatal" % what)

    env.log.info("side %s: SERR# Enable alone, and Completer Abort masked", name)
    await set_enables(env, index, 0, serr=True)
    sent = await one_case(env, aer, index, "BAR0 write of 3 DW, SERR# Enable", bar0_write_three)
    env.check(sent[MSG_NONFATAL] == 1, "side %s: SERR# Enable sent %d ERR_NONFATAL" % (name, sent[MSG_NONFATAL]))
    await set_masks(env, index, uncor_mask=UNCOR_MASK_RESET | (1 << CA_BIT))
    sent = await one_case(env, aer, index, "BAR0 write of 3 DW, Completer Abort masked", bar0_write_three)
    env.check(not any(sent.values()), "side %s: a masked CA sent %s" % (name, sent))

    env.log.info("side %s: fatal severity", name)
    await set_masks(env, index, severity=SEVERITY_RESET | (1 << CA_BIT))
    await set_enables(env, index, DEVCTL_FATAL, serr=False)
    sent = await one_case(env, aer, index, "BAR0 write of a misaligned QW, fatal severity", bar0_write_misaligned)
    env.check(sent[MSG_FATAL] == 1, "side %s: fatal CA sent %d ERR_FATAL" % (name, sent[MSG_FATAL]))

    # The writes had no effect on the scratchpads
    for offset in range(0x500, 0x510, 4):
        await side_of(env, index).rc.mem_read_dword(bar0(env, index) + offset, timeout=20, timeout_unit="us")
    await set_masks(env, index)
    await set_enables(env, index, 0, serr=False)
    await clear_status(env, aer, index)


def write_above_mps(env, index):
    """Memory write of 512 bytes through BAR2 with an MPS of 256 bytes: a malformed TLP, fatal at reset."""
    return side_of(env, index).inject(T.mem_write(BAR2_BASE[index] + 0x3000, bytes(512), rid=0x0100))


SYSTEM_ERROR_CASES = (("memory write off the allow list (CA), non-fatal", write_not_allowed, MSG_NONFATAL),
                      ("memory write above the MPS (malformed), fatal", write_above_mps, MSG_FATAL),
                      ("memory read miss (UR), advisory", read_miss, MSG_COR))
EVERY_ENABLE = DEVCTL_COR | DEVCTL_NONFATAL | DEVCTL_FATAL | DEVCTL_URRE


async def system_error_case(env, aer, index, what, make, want):
    """One error, then Signaled System Error as the PCIe rule gives it and as the model has it."""
    await one_case(env, aer, index, what, make)
    model = bool(env.model.function[index].status_err & SIGNALED_SYSTEM_ERROR)
    env.check(model == want, "model: %s leaves Signaled System Error %d, the rule gives %d" % (what, model, want))
    seen = await config_read(env, index, STATUS_COMMAND)
    env.check(bool(seen >> 16 & SIGNALED_SYSTEM_ERROR) == want, "side %s: %s: Signaled System Error %d, expected %d" % (
        "ab"[index], what, seen >> 30 & 1, want))
    return seen


async def system_error_side(env, aer, index):
    name = "ab"[index]
    await set_masks(env, index, cor_mask=COR_MASK_RESET & ~ADVISORY)

    # Only an ERR_FATAL or ERR_NONFATAL sent under SERR# Enable sets the bit
    for serr in (False, True):
        for bits in (0, EVERY_ENABLE):
            await set_enables(env, index, bits, serr)
            for what, make, kind in SYSTEM_ERROR_CASES:
                label = "%s, enables %#x, SERR# Enable %d" % (what, bits, serr)
                await system_error_case(env, aer, index, label, make, serr and kind != MSG_COR)

    env.log.info("side %s: a masked completer abort sends nothing and signals nothing", name)
    await set_masks(env, index, uncor_mask=UNCOR_MASK_RESET | (1 << CA_BIT), cor_mask=COR_MASK_RESET & ~ADVISORY)
    await system_error_case(env, aer, index, "memory write off the allow list (CA), masked, SERR# Enable 1",
                            write_not_allowed, False)
    await set_masks(env, index, cor_mask=COR_MASK_RESET & ~ADVISORY)

    env.log.info("side %s: Signaled System Error is RW1C", name)
    seen = await system_error_case(env, aer, index, "memory write off the allow list (CA), bit kept",
                                   write_not_allowed, True)
    env.check(seen >> 16 & SIGNALED_TARGET_ABORT, "side %s: Signaled Target Abort clear after a CA" % name)
    command = env.model.function[index].command
    for written, what in ((0, "0 to both bits"), (SIGNALED_TARGET_ABORT, "1 to Signaled Target Abort only"),
                          (SIGNALED_SYSTEM_ERROR, "1 to Signaled System Error")):
        await config_write(env, index, STATUS_COMMAND, (written << 16) | command)
        seen = await check_status(env, aer, index, "after writing %s" % what)
        want = written != SIGNALED_SYSTEM_ERROR
        env.check(bool(seen >> 16 & SIGNALED_SYSTEM_ERROR) == want, "side %s: Signaled System Error %d after "
                  "writing %s, expected %d" % (name, seen >> 30 & 1, what, want))
    env.check(seen >> 16 & 0xFFFF == 0x0010, "side %s: Status %#06x after clearing both bits" % (name, seen >> 16))
    await set_masks(env, index)
    await set_enables(env, index, 0, serr=False)
    await clear_status(env, aer, index)


# Tests

@cocotb.test()
async def test_aer_advisory(dut):
    """Non-posted UR and CA with non-fatal severity are advisory: ERR_COR under its mask and enables, on both sides."""
    env = Env(dut, watchdog=400000)
    aer = await gaps_setup(env)
    for index in range(2):
        await advisory_side(env, aer, index)
    await finish(env)


@cocotb.test()
async def test_aer_ur_reporting(dut):
    """Unsupported Request Reporting Enable gates every UR message and nothing else, on both sides."""
    env = Env(dut, watchdog=400000)
    aer = await gaps_setup(env)
    for index in range(2):
        await ur_reporting_side(env, aer, index)
    await finish(env)


@cocotb.test()
async def test_aer_bar0_write_size(dut):
    """A BAR0 write of a wrong size is a completer abort of a posted request, on both sides."""
    env = Env(dut, watchdog=400000)
    aer = await gaps_setup(env)
    for index in range(2):
        await bar0_write_side(env, aer, index)
    await finish(env)


@cocotb.test()
async def test_signaled_system_error(dut):
    """ERR_FATAL and ERR_NONFATAL sent under SERR# Enable set Signaled System Error (RW1C), ERR_COR never does."""
    env = Env(dut, watchdog=600000)
    aer = await gaps_setup(env)
    for index in range(2):
        await system_error_side(env, aer, index)
    await finish(env)
