# Top-level test with a unit netlist in place

import cocotb

from tb.bringup import bring_up, finish, attach_memory, random_write, window_span
from tb.env import Env
from tests.test_reads import host_read

# Transfer sizes per side (A, B), within the MPS that bring-up sets (512 and 128 bytes)
WRITE_SIZES = ((64, 512), (64, 128))
READ_SIZES = ((64, 512), (64, 256))


@cocotb.test()
async def test_netlist_smoke(dut):
    """Bring-up, posted writes and host reads both ways through both direct windows."""
    env = Env(dut, watchdog=200000)
    attach_memory(env)
    await bring_up(env, mps=(2, 0))

    # Send posted writes each way
    for index, side in enumerate((env.a, env.b)):
        for window, size in zip((2, 4), WRITE_SIZES[index]):
            env.log.info("side %s: posted write of %d bytes through BAR%d", side.name, size, window)
            side.inject(random_write(index, window=window, size=size))
    await env.quiesce()

    # Read the peer host through each window
    for index, side in enumerate((env.a, env.b)):
        for window, size in zip((2, 4), READ_SIZES[index]):
            span = window_span(env, index, window)[1]
            offset = (span // 3) & ~0xFFF
            env.log.info("side %s: host read of %d bytes through BAR%d", side.name, size, window)
            await host_read(env, index, window, offset, size)
    await finish(env)
