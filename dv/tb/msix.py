# Doorbell and MSI-X test steps

from cocotb.triggers import Event

from . import tlp as T
from .bringup import bar0, bar0_read, bar0_write, config_read, config_write
from .model import CAP_MSIX, MSIX_ENTRIES

DB_STATUS = 0x400
DB_MASK = 0x404
DB_PEER_SET = 0x408
SPAD = 0x500
PEER_SPAD = 0x540
VECTOR_MAP = 0x600
MSIX_TABLE = 0x2000
MSIX_PBA = 0x3000
APB_BAR0 = (0x4000, 0x8000)

MSIX_ENABLE = 1 << 15
FUNCTION_MASK = 1 << 14

# Message addresses lie outside every window target, so they never equal a forwarded write
MESSAGE_BASE = (0xFEE0_0000, 0xFEE1_0000)
HOST_RID = 0x0000


def message_address(index, vector):
    return MESSAGE_BASE[index] + 0x40 * vector


def message_data(index, vector):
    return 0x4D58_0000 | (index << 8) | vector


def table_offset(vector, word=0):
    return MSIX_TABLE + 16 * vector + 4 * word


async def program_vector(env, index, vector, address=None, data=None, masked=False):
    """Write one table entry through BAR0, Vector Control last."""
    address = message_address(index, vector) if address is None else address
    data = message_data(index, vector) if data is None else data
    await bar0_write(env, index, table_offset(vector, 0), address & 0xFFFFFFFF)
    await bar0_write(env, index, table_offset(vector, 1), address >> 32)
    await bar0_write(env, index, table_offset(vector, 2), data)
    await bar0_write(env, index, table_offset(vector, 3), int(masked))


async def set_msix_control(env, index, enable=True, function_mask=False):
    control = (MSIX_ENABLE if enable else 0) | (FUNCTION_MASK if function_mask else 0)
    await config_write(env, index, CAP_MSIX, control << 16)
    await config_read(env, index, CAP_MSIX)


async def enable_msix(env, index, vectors=range(MSIX_ENTRIES)):
    """Program every vector unmasked with its own address and data, then enable MSI-X."""
    env.log.info("side %s: MSI-X table and enable", "ab"[index])
    for vector in vectors:
        await program_vector(env, index, vector)
    await bar0_write(env, index, DB_MASK, 0)
    await set_msix_control(env, index, enable=True)
    for vector in (0, MSIX_ENTRIES - 1):
        await bar0_read(env, index, table_offset(vector, 0))
        await bar0_read(env, index, table_offset(vector, 3))


async def set_vector_mask(env, index, vector, masked):
    await bar0_write(env, index, table_offset(vector, 3), int(masked))
    await bar0_read(env, index, table_offset(vector, 3))


async def ring(env, index, bits):
    """Host index writes DB_PEER_SET, so the peer function's doorbell bits are set."""
    await bar0_write(env, index, DB_PEER_SET, bits)


def ring_raw(env, index, bits):
    """DB_PEER_SET write of host index as raw stimulus, queued behind what the side already holds."""
    return (env.a, env.b)[index].inject(host_write(env, index, DB_PEER_SET, bits))


def host_write(env, index, offset, value, rid=HOST_RID):
    return T.mem_write(bar0(env, index) + offset, value.to_bytes(4, "little"), rid=rid)


def host_write_qw(env, index, offset, low, high, rid=HOST_RID):
    return T.mem_write(bar0(env, index) + offset, low.to_bytes(4, "little") + high.to_bytes(4, "little"), rid=rid)


def host_read(env, index, offset, length, tag, rid=HOST_RID):
    return T.mem_read(bar0(env, index) + offset, length, rid=rid, tag=tag)


async def read_pba(env, index):
    """Read the PBA through BAR0 and APB (both checked against the model)."""
    await bar0_read(env, index, MSIX_PBA)
    await bar0_read(env, index, MSIX_PBA + 4)
    await (env.a.apb, env.b.apb)[index].read(APB_BAR0[index] + MSIX_PBA)
    return env.model.function[index].pba


def seen_writes(env, index):
    return len(env.scoreboard.msix_seen[index])


async def expect_writes(env, index, before, count, what):
    """Wait for quiescence and check that exactly count MSI-X writes reached host index since before."""
    await env.quiesce()
    arrived = seen_writes(env, index) - before
    env.check(arrived == count, "%s: %d MSI-X writes at host %s, expected %d" % (what, arrived, "ab"[index], count))
    vectors = [item.vector for _, item in env.scoreboard.msix_seen[index][before:]]
    env.log.info("%s: %d MSI-X writes at host %s, vectors %s", what, arrived, "ab"[index], vectors)
    return vectors


def queue_apb(driver, address, data=None, check=True):
    """Queue an APB access without waiting for it."""
    item = {"write": data is not None, "addr": address, "data": data or 0, "strb": 0xF if data is not None else 0,
            "event": Event(), "rdata": None, "slverr": None}
    if not check:
        item["nocheck"] = True
    driver.queue.append(item)
    return item
