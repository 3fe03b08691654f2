# Error injection into the posted ring RAM models

import random


def _walk(handle, depth, found):
    if depth < 0:
        return
    try:
        handle._discover_all()
        items = list(handle._items())
    except Exception:
        return
    names = {name for name, _ in items}
    if {"inj_valid", "inj_addr", "inj_mask"} <= names:
        found.append(handle)
        return
    for name, child in items:
        if hasattr(child, "_discover_all") and not hasattr(child, "value"):
            _walk(child, depth - 1, found)


def find_ring_rams(env):
    """Find the RAM models that carry inj_valid, inj_addr and inj_mask inside each posted buffer."""
    rams = {}
    for direction in ("a2b", "b2a"):
        name = "u_pbuf_" + direction
        pbuf = getattr(env.dut, name, None) if hasattr(env.dut, name) else None
        if pbuf is None:
            try:
                pbuf = env.dut._id(name, extended=False)
            except Exception:
                pbuf = None
        env.check(pbuf is not None, "no instance %s in mkb_top, so ECC errors cannot be injected" % name)
        found = []
        _walk(pbuf, 6, found)
        env.check(len(found) >= 1, "no RAM model with inj_valid/inj_addr/inj_mask below %s" % name)
        if len(found) > 1:
            widest = max(found, key=lambda handle: len(handle.inj_mask))
            found = [widest]
        ram = found[0]
        env.log.info("%s: injecting through %s (%d address bits, %d mask bits)", direction, ram._path,
                     len(ram.inj_addr), len(ram.inj_mask))
        rams[direction] = ram
    return rams


def find_descriptor_rams(env):
    """Find the slot descriptor RAM model (64 entries) inside each posted buffer, if it has one."""
    rams = {}
    for direction in ("a2b", "b2a"):
        found = []
        _walk(getattr(env.dut, "u_pbuf_" + direction), 6, found)
        slots = [ram for ram in found if len(ram.inj_addr) == 6]
        rams[direction] = slots[0] if slots else None
        if slots:
            env.log.info("%s: descriptors in %s (%d bits)", direction, slots[0]._path, len(slots[0].inj_mask))
    return rams


class FieldCorrupter:
    """Flips one bit of a known 32-bit value in the next RAM write that carries it."""

    def __init__(self, env, ram, value, bit):
        self.env = env
        self.ram = ram
        self.value = value
        self.bit = bit
        self.done = None
        self.reads = []
        env.hooks.append(self._sample)

    def _sample(self, cycle):
        if self.done is not None and int(self.ram.re.value):
            self.reads.append((cycle, self.ram.raddr.value.to_unsigned()))

    def close(self):
        self.env.hooks.remove(self._sample)

    async def run(self, max_cycles):
        ram = self.ram
        width = len(ram.wdata)
        for _ in range(max_cycles):
            await self.env.next_cycle()

            # Look for the value at a DW position of the write due at the next edge
            if not int(ram.we.value):
                continue
            data = ram.wdata.value.to_unsigned()
            for position in range(0, width - 31, 32):
                if (data >> position) & 0xFFFFFFFF == self.value:
                    address = ram.waddr.value.to_unsigned()
                    request(ram, address, 1 << (position + self.bit))
                    self.done = (self.env.cycle, address, position)
                    self.env.log.info("flipping bit %d of DW at bit %d of %s word %d in cycle %d", self.bit,
                                      position, ram._path, address, self.env.cycle)
                    return self.done
        return None


def error_mask(width, bits):
    """Flip bits inside the first 64 data bits, so a double error lands in one code word."""
    positions = random.sample(range(min(width, 64)), bits)
    return sum(1 << position for position in positions), positions


def stored_word(ram, address):
    storage = getattr(ram, "mem", None)
    if storage is None:
        return None
    return storage[address].value.to_unsigned()


def request(ram, address, mask):
    # The model takes inj_valid for one clock edge and clears it itself.
    ram.inj_addr.value = address
    ram.inj_mask.value = mask
    ram.inj_valid.value = 1


async def inject_all_lines(env, ram, bits):
    """Flip the same random bits of every word of the RAM."""
    mask, positions = error_mask(len(ram.inj_mask), bits)
    depth = 1 << len(ram.inj_addr)
    env.log.info("flipping bits %s in %d words of %s", positions, depth, ram._path)

    # Request one flip per address through the injection port
    before = stored_word(ram, 0)
    for address in range(depth):
        request(ram, address, mask)
        await env.next_cycle()
    await env.next_cycle()
    after = stored_word(ram, 0)
    if before is None or after == before ^ mask:
        return

    # Flip the stored words directly when the port did not take effect
    env.log.warning("%s: the injection port did not flip word 0; flipping the stored words directly", ram._path)
    storage = ram.mem
    for address in range(depth):
        storage[address].value = storage[address].value.to_unsigned() ^ mask
    await env.next_cycle()


class WriteCorrupter:
    """Corrupts every write into one ring address while armed, at the moment it is written."""

    def __init__(self, env, ram, bits=2):
        self.env = env
        self.ram = ram
        self.mask, self.positions = error_mask(len(ram.inj_mask), bits)
        self.target = None
        self.armed = False
        self.requested = False
        self.writes = []
        self.fallbacks = 0
        self.written = []
        self.reads = []
        env.hooks.append(self._sample)

    def _sample(self, cycle):
        ram = self.ram
        if hasattr(ram, "re") and int(ram.re.value):
            self.reads.append((cycle, ram.raddr.value.to_unsigned()))
        if not int(ram.we.value):
            return
        address = ram.waddr.value.to_unsigned()
        self.written.append((cycle, address))
        if self.armed and address == self.target:
            self.writes.append((cycle, ram.wdata.value.to_unsigned(), self.requested))

    async def run(self, until, skip=0):
        """Pick the write after the first skip writes and corrupt every write to that address until until()."""
        env = self.env
        ram = self.ram
        checked = 0
        seen = 0
        self.armed = True
        finishing = 2
        while finishing:
            if until():
                finishing -= 1
            await env.next_cycle()

            # Check that each finished write stored the corrupted word
            while checked < len(self.writes) and self.writes[checked][0] < env.cycle:
                cycle, wdata, requested = self.writes[checked]
                checked += 1
                seen = stored_word(ram, self.target)
                if seen is not None and seen != wdata ^ self.mask:
                    self.fallbacks += 1
                    env.log.warning("%s: write to line %d in cycle %d not corrupted through the port (%s); "
                                    "flipping the stored word directly", ram._path, self.target, cycle,
                                    "requested" if requested else "not requested in time")
                    ram.mem[self.target].value = wdata ^ self.mask

            # Request corruption of the write due at the next edge
            # Sampling the write port at the falling edge is safe because it comes from registers.
            self.requested = False
            if finishing == 2 and int(ram.we.value):
                address = ram.waddr.value.to_unsigned()
                seen += 1
                if self.target is None and seen > skip:
                    self.target = address
                    env.log.info("corrupting ring line %d of %s (bits %s) from cycle %d", address, ram._path,
                                 self.positions, env.cycle)
                if address == self.target:
                    request(ram, address, self.mask)
                    self.requested = True
        self.armed = False
        return self.target

    def close(self):
        self.env.hooks.remove(self._sample)


class RingTrace:
    """Records every write (with its data) and every read of one RAM model."""

    def __init__(self, env, ram):
        self.env = env
        self.ram = ram
        self.writes = []
        self.reads = []
        env.hooks.append(self._sample)

    def _sample(self, cycle):
        ram = self.ram
        if int(ram.we.value):
            self.writes.append((cycle, ram.waddr.value.to_unsigned(), ram.wdata.value.to_unsigned()))
        if int(ram.re.value):
            self.reads.append((cycle, ram.raddr.value.to_unsigned()))

    def reads_of(self, address, after):
        return [cycle for cycle, line in self.reads if line == address and cycle > after]

    def close(self):
        self.env.hooks.remove(self._sample)


async def corrupt_stored(env, ram, address, mask):
    """Flip the mask bits of one stored word through the injection port, or directly if the port does not."""
    before = stored_word(ram, address)
    request(ram, address, mask)
    await env.next_cycle()
    await env.next_cycle()
    after = stored_word(ram, address)
    if before is None or after == before ^ mask:
        return "port"

    # Fall back to the storage array
    env.log.warning("%s: the injection port did not flip word %d; flipping the stored word directly", ram._path,
                    address)
    ram.mem[address].value = before ^ mask
    await env.next_cycle()
    return "mem"
