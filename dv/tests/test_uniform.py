"""Uniform random unicast at 95% load."""

import cocotb

from mcq_defs import MODE_FOUR
from throughput import measure


def everyone(src, ports):
    return list(range(ports))


@cocotb.test()
async def test_uniform(dut):
    await measure(dut, 403, "uniform 95%", everyone, "random", 0.95)


@cocotb.test()
async def test_uniform_four_classes(dut):
    await measure(dut, 404, "uniform 95%, four classes", everyone, "random", 0.95,
                  mode=MODE_FOUR)
