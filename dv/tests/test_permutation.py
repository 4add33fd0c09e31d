"""One-to-one permutations at full load in one-class mode."""

import cocotb

from mcq_defs import MAX_BYTES
from throughput import measure


@cocotb.test()
async def test_permutation_max(dut):
    def destinations(src, ports):
        return [(src + 7) % ports]
    await measure(dut, 401, "permutation 10-word", destinations, MAX_BYTES, 1.0)


@cocotb.test()
async def test_permutation_random(dut):
    def destinations(src, ports):
        return [(src + 13) % ports]
    await measure(dut, 402, "permutation random", destinations, "random", 1.0)
