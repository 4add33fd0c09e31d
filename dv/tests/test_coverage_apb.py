"""Register accesses refused for their address."""

import cocotb

from drain import row_register
from fabric_env import FabricEnv
from latency import column_register
from mcq_defs import D, MAX_BYTES


@cocotb.test()
async def test_unaligned_access(dut):
    env = FabricEnv(dut, seed=2401, cycle_limit=20000)
    await env.start()
    ports = env.num_ports
    targets = [
        ("HOL_TIMEOUT", D["REG_HOL_TIMEOUT"]),
        ("ROW_MODE of the last row", row_register(ports - 1, D["REG_ROW_MODE"])),
        ("COL_QUANTA of column 0", column_register(0, D["REG_COL_QUANTA"])),
    ]

    # Expect PSLVERR, a zero read and no change for every byte offset
    for name, address in targets:
        before = await env.read_reg(address)
        for offset in (1, 2, 3):
            data = await env.apb.read(address + offset, error_expected=True)
            value = int.from_bytes(data, "little")
            if value:
                env.error(f"read of {name} at offset {offset} returned {value:#x}, expected 0")
            await env.apb.write(address + offset, ~before & 0xFFFFFFFF, error_expected=True)
        after = await env.read_reg(address)
        if after != before:
            env.error(f"{name} changed from {before:#x} to {after:#x} by refused writes")
        env.log.info("APB: %s refused at offsets 1 to 3, value %#x kept", name, before)

    # Expect clean traffic after the refused accesses
    for src in range(ports):
        env.offer(env.new_packet(src, 1 << ((src + 1) % ports), 0, MAX_BYTES))
    await env.drain(limit=4000)
    env.finish()
