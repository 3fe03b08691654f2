# Containment and timeout helpers

from . import tlp as T
from .bringup import (attach_memory, bring_up, config_read, config_write, open_windows, read_raw, set_device_control,
                      DEVICE)
from .model import EVT_CPL_TIMEOUT
from .readmodel import byte_range, CYCLES_PER_US, MAX_BYTE_COUNT

APB_CPL_TIMEOUT = 0x100
APB_QUARANTINE = 0x104
APB_CPL_MODE = 0x108
APB_COUNTER = 0x280
APB_SIDE_STRIDE = 0x100
APB_OCC_TAGS = 0x180
APB_OCC_QUEUES = 0x184
APB_OCC_PBUF = 0x188
APB_OCC_STRIDE = 0x10
CMD_MEMORY = 0x2
CMD_BUS_MASTER = 0x4
SWEEP_ROUND_CYCLES = 256


class Occupancy:
    """One direction's occupancy registers, decoded."""

    def __init__(self, tags, queues, pbuf):
        self.tags_busy = tags & 0x1FF
        self.tags_quarantined = (tags >> 16) & 0x1FF
        self.reads_waiting = queues & 0x3F
        self.pbuf_headers = (queues >> 16) & 0x7F
        self.pbuf_units = pbuf & 0x7FF
        self.raw = (tags, queues, pbuf)

    def fields(self):
        return (self.tags_busy, self.tags_quarantined, self.reads_waiting, self.pbuf_headers, self.pbuf_units)

    def __repr__(self):
        return "tags %d (quarantined %d), reads waiting %d, posted headers %d, posted units %d" % self.fields()


async def occupancy(env, direction):
    values = []
    for offset in (APB_OCC_TAGS, APB_OCC_QUEUES, APB_OCC_PBUF):
        value, slverr = await read_raw(env, offset + APB_OCC_STRIDE * direction)
        env.check(not slverr, "APB read of occupancy register 0x%04x ended with pslverr" % (
            offset + APB_OCC_STRIDE * direction))
        values.append(value)
    return Occupancy(*values)


async def check_idle_occupancy(env, quarantined=(0, 0), what="at quiescence"):
    """Every occupancy field of both directions is 0, except the tags still in quarantine."""
    for direction, name in enumerate(("A2B", "B2A")):
        seen = await occupancy(env, direction)
        env.log.info("%s occupancy %s: %r", name, what, seen)
        want = (quarantined[direction], quarantined[direction], 0, 0, 0)
        env.check(seen.fields() == want, "%s occupancy %s: %r, expected tags %d (quarantined %d) and nothing else" % (
            name, what, seen, want[0], want[1]))


async def end_after_quarantine(env, peer, quarantine_us, timeouts):
    """Drop the reads b holds, wait out their quarantine, and check CPL_TIMEOUT of b and the occupancy."""
    peer.held.clear()
    await env.cycles(2 * quarantine_us * CYCLES_PER_US + 2 * SWEEP_ROUND_CYCLES)
    await env.quiesce(max_cycles=20000)
    seen = await counter_raw(env, 1, EVT_CPL_TIMEOUT)
    env.check(seen == timeouts, "CPL_TIMEOUT of b reads %d, expected %d" % (seen, timeouts))
    await check_idle_occupancy(env)
    peer.stop()


async def counter_raw(env, index, event):
    value, _ = await read_raw(env, APB_COUNTER + APB_SIDE_STRIDE * index + 4 * event)
    return value


async def program_timeouts(env, timeout_us=None, quarantine_us=None, mode=None):
    if timeout_us is not None:
        await env.a.apb.write(APB_CPL_TIMEOUT, timeout_us)
    if quarantine_us is not None:
        await env.a.apb.write(APB_QUARANTINE, quarantine_us)
    if mode is not None:
        await env.a.apb.write(APB_CPL_MODE, mode)
    await env.a.apb.read(APB_CPL_MODE)


class Answers:
    """Every completion that leaves on one side, by requester ID and tag, with the side's link events."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.seen = {}
        original = side.tx.on_tlp

        def hook(raw):
            if raw.type == T.TYPE_CPL:
                fields = T.parse(raw.dws)
                self.seen.setdefault((fields["rid"], fields["tag"]), []).append(raw)
            original(raw)
        side.tx.on_tlp = hook

    def of(self, raw):
        fields = T.parse(raw.dws)
        return self.seen.get((fields["rid"], fields["tag"]), [])

    def complete(self, raw):
        return completion_set_done(raw, self.of(raw))


async def wait_answers(env, answers, reads, max_cycles, what):
    """Wait until every read has its whole completion set, and say which did not."""
    for _ in range(max_cycles):
        if all(answers.complete(raw) for raw in reads):
            return
        await env.next_cycle()
    missing = [raw for raw in reads if not answers.complete(raw)]
    env.fail("%s: %d of %d reads unanswered after %d cycles, the first %r arrived in cycle %s" % (
        what, len(missing), len(reads), max_cycles, missing[0], missing[0].done_cycle))


def completion_set_done(request, completions):
    """Whether the completions of a read form a finished set (last byte reached or an error status)."""
    fields = T.parse(request.dws)
    first_byte, byte_count = byte_range(fields["address"], fields["length"], fields["first_be"], fields["last_be"])
    remaining = byte_count
    for cpl in completions:
        cfields = T.parse(cpl.dws)
        if cfields["status"] != T.CPL_SC:
            return True
        remaining -= min(remaining, 4 * cpl.length - (cfields["lower_address"] & 3))
    return remaining == 0


def check_completion_set(env, request, completions, what=""):
    """One completion set with whole byte counts in address order, ending at the last byte or an error status."""
    fields = T.parse(request.dws)
    first_byte, byte_count = byte_range(fields["address"], fields["length"], fields["first_be"], fields["last_be"])
    label = "%s%r" % (what and what + ": ", request)
    env.check(completions, "%s got no completion" % label)
    remaining = byte_count
    address = first_byte
    ended = False
    for number, cpl in enumerate(completions):
        cfields = T.parse(cpl.dws)
        env.check(not ended, "%s: completion %d %r follows the end of its set" % (label, number, cpl))
        env.check(not cpl.nullify, "%s: completion %d was nullified" % (label, number))
        field = remaining % MAX_BYTE_COUNT
        env.check(cfields["byte_count"] == field, "%s: completion %d has Byte Count %d, %d bytes remain" % (
            label, number, cfields["byte_count"], remaining))
        env.check(cfields["lower_address"] == address & 0x7F, "%s: completion %d has Lower Address %#x, next byte %#x"
                  % (label, number, cfields["lower_address"], address))
        if cfields["status"] != T.CPL_SC:
            env.check(not cpl.has_data, "%s: error completion %d carries data" % (label, number))
            ended = True
            continue
        carried = 4 * cpl.length - (cfields["lower_address"] & 3)
        env.check(carried > 0 and (carried >= remaining or (address + carried) % 64 == 0),
                  "%s: completion %d ends off a 64-byte boundary" % (label, number))
        carried = min(carried, remaining)
        remaining -= carried
        address += carried
        ended = remaining == 0
    env.check(ended, "%s: %d bytes never arrived" % (label, remaining))


async def relink(env, index, mps=None, mrrs=None, windows=True):
    """Bring a side back: link up, enumeration, Memory Space and Bus Master Enable, windows."""
    side = (env.a, env.b)[index]
    await side.link_up()
    env.log.info("side %s: link up again at cycle %d", side.name, side.link_up_cycle)
    await side.rc.enumerate(timeout=20, timeout_unit="us")
    device = side.rc.find_device(DEVICE)
    env.check(device is not None, "%s: root complex did not find the function again" % side.name)
    await device.enable_device()
    await device.set_master()
    side.device = device
    if mps is not None or mrrs is not None:
        await set_device_control(env, index, mps=mps, mrrs=mrrs)
    if windows:
        await open_windows(env, indices=(index,))
    await env.quiesce()


async def set_bus_master(env, index):
    """Set Bus Master Enable and return the configuration write as the bridge received it."""
    side = (env.a, env.b)[index]
    command = await config_read(env, index, 0x04)
    await config_write(env, index, 0x04, (command & 0xFFFF) | CMD_MEMORY | CMD_BUS_MASTER)
    name = side.name
    return [raw for seen, raw, outcome in env.model.outcomes if seen == name and raw.type == T.TYPE_CFG0
            and raw.has_data][-1]


async def contain_setup(env, mps=256, mrrs=512, timeout_us=None, quarantine_us=None, mode=None):
    """Both sides up with both direct windows open, MPS and MRRS given in bytes for both sides or as (a, b)."""
    sizes = mps if isinstance(mps, tuple) else (mps, mps)
    requests = mrrs if isinstance(mrrs, tuple) else (mrrs, mrrs)
    attach_memory(env)
    await bring_up(env, mps=tuple(size.bit_length() - 8 for size in sizes))
    for index in range(2):
        await set_device_control(env, index, mps=sizes[index], mrrs=requests[index])
    await program_timeouts(env, timeout_us, quarantine_us, mode)
    await env.quiesce()


async def take_down(env, index, hot):
    """Link-down or hot reset of one side; return the cycle in which link_up or hot_reset is first driven."""
    side = (env.a, env.b)[index]
    down = env.cycle + 1
    if hot:
        env.log.info("hot reset of side %s at cycle %d", side.name, down)
        side.hot_reset()
        await env.next_cycle()
    else:
        env.log.info("link-down of side %s at cycle %d", side.name, down)
    side.link_down()
    return down


class UsableMonitor:
    """Fails the test on a request TLP that leaves on a side the model holds not usable.

    The transmit ports are read directly, because the shim ignores the beats of a side that it counts as down.
    """

    # A Command or PowerState write takes effect some cycles after its last beat, and a request already past the
    # gate by then still leaves, so a request is judged only from this many cycles after such a write.
    CONFIG_GRACE_CYCLES = 64

    def __init__(self, env):
        self.env = env
        self.usable = [False, False]
        self.judged_from = [0, 0]
        self.hot_reset_seen = [False, False]
        self.requests = [[], []]
        env.hooks.append(self.tick)

    def stop(self):
        if self.tick in self.env.hooks:
            self.env.hooks.remove(self.tick)

    def tick(self, cycle):
        env = self.env
        if env.in_reset:
            return
        for index, side in enumerate((env.a, env.b)):
            self.follow(index, side, cycle)
            for dws in self.starts(side):
                typ = (dws[0] >> 24) & 0x1F
                if typ in (T.TYPE_CPL, T.TYPE_CPL + 1) or typ & 0x18 == 0x10:
                    continue
                self.requests[index].append((cycle, dws))
                if not self.usable[index] and cycle >= self.judged_from[index]:
                    env.fail("%s: request %s left in cycle %d while side %s is not usable (judged from cycle %d)"
                             % (side.name, " ".join("%08x" % dw for dw in dws), cycle, side.name,
                                self.judged_from[index]))
            self.hot_reset_seen[index] = bool(int(side.hot_reset_sig.value))

    def follow(self, index, side, cycle):
        """Track the model's usable state and the first cycle in which a request toward the side is an error."""
        usable = self.env.model.usable(index)
        if usable:
            self.usable[index] = True
            return

        # Judge from the next cycle after a down event, and after the grace after a configuration change
        if side.down_noted:
            start = cycle if self.hot_reset_seen[index] else cycle + 1
        else:
            start = cycle + self.CONFIG_GRACE_CYCLES
        if self.usable[index]:
            self.judged_from[index] = start
        else:
            self.judged_from[index] = min(self.judged_from[index], start)
        self.usable[index] = False

    @staticmethod
    def starts(side):
        """First three DWs of every TLP that starts in this cycle's accepted transmit beat."""
        signals = side.tx_sig
        if not int(signals["valid"].value) or not int(signals["ready"].value):
            return []
        sop = signals["sop"].value.to_unsigned()
        if not sop:
            return []
        data = signals["data"].value.to_unsigned()
        found = []
        for half in range(2):
            if sop >> half & 1:
                found.append([(data >> (512 * half + 32 * k)) & 0xFFFFFFFF for k in range(3)])
        return found
