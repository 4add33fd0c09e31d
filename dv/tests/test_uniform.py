"""Uniform random unicast at 95% load."""

import cocotb

from fabric_env import FabricEnv
from mcq_defs import D
from throughput import measure


@cocotb.test()
async def test_uniform(dut):
    def destinations(src, ports):
        return list(range(ports))
    await measure(dut, 403, "uniform 95%", destinations, "random", 0.95)


@cocotb.test(expect_fail=True)
async def test_uniform_four_classes(dut):
    env = FabricEnv(dut, seed=404, cycle_limit=4000)
    await env.start()

    # Ask every row for four classes of 32 words, then wait for the commit
    for row in range(env.num_ports):
        base = D["REG_ROW_BASE"] + row * D["REG_ROW_STRIDE"]
        await env.write_reg(base + D["REG_ROW_MODE"], D["MODE_FOUR"])
        await env.write_reg(base + D["REG_ROW_REGION"], 0x20202020)
        await env.write_reg(D["REG_ROW_COMMIT"], row | (1 << D["COMMIT_GO"]))
    for _ in range(200):
        if not await env.read_reg(D["REG_ROW_PENDING"]):
            break
        await env.cycles(10)
    pending = await env.read_reg(D["REG_ROW_PENDING"])
    assert pending == 0, f"row commits still pending ({pending:#x}), four-class mode not applied"
