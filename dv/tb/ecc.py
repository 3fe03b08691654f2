# Error injection into the posted ring RAM models

import random

from cocotb.handle import Force, Release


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


async def inject_all_lines(env, ram, bits):
    """Flip the same random bits of every word of the RAM."""
    width = len(ram.inj_mask)
    positions = random.sample(range(min(width, 64)), bits)
    mask = sum(1 << position for position in positions)
    depth = 1 << len(ram.inj_addr)
    env.log.info("flipping bits %s in %d words of %s", positions, depth, ram._path)

    # Try the injection inputs first, forced because the parent ties them off.
    ram.inj_valid.value = Force(1)
    ram.inj_addr.value = Force(0)
    ram.inj_mask.value = Force(mask)
    await env.next_cycle()
    held = int(ram.inj_valid.value)
    if held:
        for address in range(1, depth):
            ram.inj_addr.value = Force(address)
            await env.next_cycle()
    ram.inj_valid.value = Release()
    ram.inj_addr.value = Release()
    ram.inj_mask.value = Release()
    if held:
        return

    # Verilator drops the forced values, so flip the stored words of the model instead.
    storage = getattr(ram, "mem", None)
    env.check(storage is not None, "%s: inj_valid cannot be driven and the model has no visible storage, "
              "so ECC errors cannot be injected" % ram._path)
    env.log.warning("%s: inj_valid did not hold a forced value; flipping the stored words directly", ram._path)
    for address in range(depth):
        word = storage[address].value.to_unsigned()
        storage[address].value = word ^ mask
    await env.next_cycle()
