"""Smoke test: a few unicast packets from every input."""

import cocotb

from fabric_env import FabricEnv
from mcq_regs import regs


@cocotb.test()
async def test_smoke(dut):
    env = FabricEnv(dut, seed=11, cycle_limit=8000)
    await env.start()
    env.log.info("smoke: reading the identification register")
    ident = await env.read_reg(regs.REG_ID)
    expected = regs.ID_VALUE
    if ident != expected:
        env.error(f"ID register {ident:#010x}, expected {expected:#010x}")

    # Send four packets from every input to a spread of outputs
    for src in range(env.num_ports):
        for index in range(4):
            out = (src + index) % env.num_ports
            length = env.rng.randrange(32, 321, 4)
            env.offer(env.new_packet(src, 1 << out, 0, length))
    env.log.info("smoke: %d packets offered", 4 * env.num_ports)
    await env.drain(limit=6000)
    env.finish()
