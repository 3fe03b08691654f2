# Status register error bits

import cocotb

from tb import tlp as T
from tb.bringup import bar0, bring_up, config_read, config_write, finish, ALLOWED_RIDS, BAR2_BASE
from tb.env import Env
from tb.model import (CAP_EXP, CMD_SERR, DEVCTL_FATAL_REPORTING, DEVCTL_NONFATAL_REPORTING, MSG_ERR_FATAL,
                      MSG_ERR_NONFATAL, STATUS_DETECTED_PARITY_ERROR, STATUS_SIGNALED_SYSTEM_ERROR, swap32)
from test_read_cases import Read, read_setup

A, B = 0, 1
STATUS_COMMAND = 0x04
DEVICE_CONTROL = CAP_EXP + 0x08
CACHE_LINE = 0x0C
HDR_MOD = 256
PH = 0
# Enough writes toward a held side to fill its posted queue with room to spare
HELD_WRITES = 24
SETTLE_CYCLES = 200
TOGGLE_CYCLES = 100
RAW_TAG = 0xC0
STRAY_COMPLETER = 0x0500
STRAY_TAG = 0x3F


def status_bit(value, bit):
    """A Status bit as it sits in the upper half of the Command and Status DW."""
    return bool(value >> 16 & bit)


async def clear_status(env, index):
    """Write 1 to every error bit of Status, keeping Command."""
    command = env.model.function[index].command
    await config_write(env, index, STATUS_COMMAND, ((STATUS_DETECTED_PARITY_ERROR | STATUS_SIGNALED_SYSTEM_ERROR)
                                                    << 16) | command)


async def check_status_bit(env, index, bit, want, what):
    """Read Status after quiescence; the model and the rule must agree, and the scoreboard checks the read."""
    await env.quiesce()
    model = status_bit(env.model.function[index].cfg_read(STATUS_COMMAND), bit)
    env.check(model == want, "model: %s leaves Status bit %d of %s at %d, the rule gives %d" % (
        what, bit.bit_length() - 1, "ab"[index], model, want))
    seen = await config_read(env, index, STATUS_COMMAND)
    env.log.info("%s: Status of %s reads %#06x", what, "ab"[index], seen >> 16)
    env.check(status_bit(seen, bit) == want, "%s: Status bit %d of %s reads %d, expected %d" % (
        what, bit.bit_length() - 1, "ab"[index], status_bit(seen, bit), want))


def config_write_raw(env, index, offset, value, ep):
    """Type 0 configuration write sent past the root complex model, poisoned if ep."""
    function = env.model.function[index]
    header = [T.dw0(T.FMT_3DW_D, T.TYPE_CFG0, 1, ep=ep), (ALLOWED_RIDS[0] << 16) | (RAW_TAG << 8) | 0xF,
              (function.bus << 24) | (function.dev << 19) | (offset & 0xFFC)]
    return (env.a, env.b)[index].inject(T.RawTlp(header + [swap32(value)]))


def hold_posted(side):
    side.tx.mode[PH] = "starve"
    side.tx.release(PH)
    side.tx.limit[PH] = side.tx.consumed[PH]


def release_posted(side):
    side.tx.limit[PH] = (side.tx.consumed[PH] + side.tx_fc_init[PH]) % HDR_MOD
    side.tx.mode[PH] = "free"


async def fill_posted_queue(env, index, round_number):
    """Hold the posted credits of side index and send writes toward it from the other side until its posted
    queue is full."""
    side, other = (env.a, env.b)[index], (env.b, env.a)[index]
    hold_posted(side)
    base = BAR2_BASE[1 - index] + 0x10000 * round_number
    writes = [other.inject(T.mem_write(base + 0x40 * number, bytes(range(number, number + 64)),
                                       rid=ALLOWED_RIDS[0])) for number in range(HELD_WRITES)]
    await env.wait_for(lambda: writes[-1].done_cycle is not None, 2000, "the writes toward %s to be taken" % side.name)
    await env.cycles(SETTLE_CYCLES)
    env.check(env.model.posted_blocked(index), "model: the posted queue toward %s is not held full" % side.name)
    env.log.info("%d writes toward %s wait behind withheld posted credits", HELD_WRITES, side.name)


def stray_completion(env, index):
    """A completion for no outstanding read: an Unexpected Completion, non-fatal and unmasked at reset."""
    rid = env.model.function[index].rid()
    side = (env.a, env.b)[index]
    return side.inject(T.completion(STRAY_COMPLETER, T.CPL_SC, rid, STRAY_TAG, 4, 0, data=[0x12345678]))


def write_above_mps(env, index):
    """A write through BAR2 of twice the MPS: malformed, and fatal at reset."""
    size = 2 * env.model.function[index].mps_bytes()
    side = (env.a, env.b)[index]
    return side.inject(T.mem_write(BAR2_BASE[index] + 0x3000, bytes(size), rid=ALLOWED_RIDS[0]))


async def set_enables(env, index, devctl_bits, serr):
    function = env.model.function[index]
    await config_write(env, index, DEVICE_CONTROL, (function.devctl & ~0xF & 0xFFFF) | devctl_bits)
    command = function.command & ~CMD_SERR
    await config_write(env, index, STATUS_COMMAND, command | (CMD_SERR if serr else 0))
    await clear_status(env, index)
    await env.quiesce()


async def restore_enables(env, index):
    function = env.model.function[index]
    await config_write(env, index, STATUS_COMMAND, function.command & ~CMD_SERR)
    await config_write(env, index, DEVICE_CONTROL, function.devctl & ~0xF & 0xFFFF)
    await clear_status(env, index)


def messages_sent(env, index, kind):
    return env.scoreboard.messages_seen[index].get(kind, 0)


async def system_error_round(env, index, round_number, devctl_bits, serr_before, serr_after):
    """Raise ERR_NONFATAL while the posted queue is full, so that it is handed to the transmit path at once and
    waits there, change SERR# Enable while it waits, then let it leave and read Signaled System Error."""
    function = env.model.function[index]
    name = "ab"[index]
    what = "ERR_NONFATAL raised with SERR# Enable %d, which is %d while it waits" % (serr_before, serr_after)
    env.log.info("%s: %s", name, what)
    await set_enables(env, index, devctl_bits, serr_before)
    sent_before = messages_sent(env, index, MSG_ERR_NONFATAL)

    # Raise the message behind a full posted queue
    await fill_posted_queue(env, index, round_number)
    stray_completion(env, index)
    await env.cycles(TOGGLE_CYCLES)
    waiting = env.scoreboard.messages[index]
    env.check(len(waiting) == 1 and waiting[0].samples == {serr_before} and waiting[0].held,
              "model: %s waits as %r with SERR# Enable samples %s, expected one message handed over under %d "
              "and held" % (what, waiting, waiting[0].samples if waiting else None, serr_before))

    # Change SERR# Enable, whose completion waits behind the held writes too
    task = cocotb.start_soon(config_write(env, index, STATUS_COMMAND,
                                          (function.command & ~CMD_SERR) | (CMD_SERR if serr_after else 0)))
    await env.cycles(TOGGLE_CYCLES)
    env.check(waiting and waiting[0].samples == {serr_before} and waiting[0].held,
              "model: %s took a new SERR# Enable sample or entered the posted queue while it was full" % what)
    release_posted((env.a, env.b)[index])
    await task
    await env.quiesce()
    sent = messages_sent(env, index, MSG_ERR_NONFATAL) - sent_before
    env.check(sent == 1, "%s: %s sent %d ERR_NONFATAL, expected 1" % (name, what, sent))

    # The message was handed over before the change, so the bit follows the value at the error
    await check_status_bit(env, index, STATUS_SIGNALED_SYSTEM_ERROR, serr_before, what)
    await restore_enables(env, index)


async def second_message_round(env, index, round_number):
    """Raise ERR_NONFATAL and then ERR_FATAL while the posted queue is full and SERR# Enable is clear, set SERR#
    Enable while both wait, then let them leave. The second is handed over only when the first enters the
    posted queue, so it takes SERR# Enable set."""
    name = "ab"[index]
    what = "ERR_FATAL raised behind a held ERR_NONFATAL, SERR# Enable set while both wait"
    env.log.info("%s: %s", name, what)
    await set_enables(env, index, DEVCTL_NONFATAL_REPORTING | DEVCTL_FATAL_REPORTING, False)
    sent_before = [messages_sent(env, index, kind) for kind in (MSG_ERR_NONFATAL, MSG_ERR_FATAL)]

    # Raise both messages behind a full posted queue
    await fill_posted_queue(env, index, round_number)
    stray_completion(env, index)
    await env.cycles(TOGGLE_CYCLES)
    write_above_mps(env, index)
    await env.cycles(TOGGLE_CYCLES)
    waiting = env.scoreboard.messages[index]
    kinds = [message.kind for message in waiting]
    env.check(kinds == [MSG_ERR_NONFATAL, MSG_ERR_FATAL] and waiting[0].samples == {False} and waiting[0].held
              and not waiting[1].samples, "model: %s waits as %r with samples %s, expected ERR_NONFATAL handed "
              "over under 0 and ERR_FATAL not yet" % (what, waiting, [message.samples for message in waiting]))

    # Set SERR# Enable while both wait
    function = env.model.function[index]
    task = cocotb.start_soon(config_write(env, index, STATUS_COMMAND, function.command | CMD_SERR))
    await env.cycles(TOGGLE_CYCLES)
    env.check(len(waiting) == 2 and not waiting[1].samples and waiting[0].samples == {False},
              "model: %s was handed over while the posted queue was full" % what)
    release_posted((env.a, env.b)[index])
    await task
    await env.quiesce()
    sent = [messages_sent(env, index, kind) - before
            for kind, before in zip((MSG_ERR_NONFATAL, MSG_ERR_FATAL), sent_before)]
    env.check(sent == [1, 1], "%s: %s sent %d ERR_NONFATAL and %d ERR_FATAL, expected one each" % (
        name, what, sent[0], sent[1]))

    await check_status_bit(env, index, STATUS_SIGNALED_SYSTEM_ERROR, True, what)
    await restore_enables(env, index)


@cocotb.test()
async def test_detected_parity_error(dut):
    """Every poisoned TLP received by a side sets Detected Parity Error of its function, which is RW1C."""
    env = Env(dut, watchdog=200000)
    tags, peer, requester = await read_setup(env, auto=False)
    await check_status_bit(env, A, STATUS_DETECTED_PARITY_ERROR, False, "after enumeration")

    cases = (("poisoned write through BAR2", lambda: env.a.inject(
                  T.mem_write(BAR2_BASE[A] + 0x3000, bytes(range(64)), rid=ALLOWED_RIDS[0], ep=1)), True),
             ("poisoned BAR0 write", lambda: env.a.inject(
                  T.mem_write(bar0(env, A) + 0x500, bytes(4), rid=ALLOWED_RIDS[0], ep=1)), True),
             ("poisoned configuration write", lambda: config_write_raw(env, A, CACHE_LINE, 0x10, ep=1), True),
             ("nullified poisoned write", lambda: env.a.inject(nullified(
                  T.mem_write(BAR2_BASE[A] + 0x3100, bytes(range(64)), rid=ALLOWED_RIDS[0], ep=1))), False),
             ("good write through BAR2", lambda: env.a.inject(
                  T.mem_write(BAR2_BASE[A] + 0x3200, bytes(range(64)), rid=ALLOWED_RIDS[0])), False))
    for what, send, want in cases:
        env.log.info("a: %s", what)
        send()
        await check_status_bit(env, A, STATUS_DETECTED_PARITY_ERROR, want, what)
        await clear_status(env, A)
        await check_status_bit(env, A, STATUS_DETECTED_PARITY_ERROR, False, "%s, then cleared" % what)

    # A poisoned completion is received by side b, and a gets a poisoned piece that it does not count
    env.log.info("b: poisoned completion for a read from a")
    read = Read(env, tags, 2, 0x4000, 16)
    env.a.inject(read.raw)
    await env.wait_for(lambda: peer.waiting, 2000, "the sub-request on b")
    peer.answer(peer.waiting.pop(0), poison=(0,))
    await check_status_bit(env, B, STATUS_DETECTED_PARITY_ERROR, True, "poisoned completion on b")
    await check_status_bit(env, A, STATUS_DETECTED_PARITY_ERROR, False, "poisoned piece sent to a")
    await clear_status(env, B)
    await check_status_bit(env, B, STATUS_DETECTED_PARITY_ERROR, False, "poisoned completion on b, then cleared")
    await finish(env)


def nullified(raw):
    raw.nullify = True
    return raw


@cocotb.test()
async def test_system_error_sampling(dut):
    """Signaled System Error follows SERR# Enable as it reads when the message is handed to the transmit path."""
    env = Env(dut, watchdog=200000)
    await bring_up(env)
    for index in (A, B):
        await system_error_round(env, index, 1, DEVCTL_NONFATAL_REPORTING, False, True)
        await system_error_round(env, index, 2, 0, True, False)
        await system_error_round(env, index, 3, DEVCTL_NONFATAL_REPORTING, True, True)
        await second_message_round(env, index, 4)
    await finish(env)
