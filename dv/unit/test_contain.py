# Drain unit tests

import cocotb

from unit_bench import Bench

TICK_CYCLES = 1024


class ContainBench(Bench):
    """Drive the drain unit with every row idle and empty."""

    def __init__(self, dut, seed, max_cycles):
        super().__init__(dut, seed, max_cycles)
        self.ports = int(dut.NUM_PORTS.value)

    async def reset(self):
        dut = self.dut
        dut.rst.value = 1
        dut.s_drain_go.value = 0
        dut.s_drain_row.value = 0
        dut.s_drain_discard.value = 0
        dut.s_drain_resume.value = 0
        dut.s_ingress_idle.value = (1 << self.ports) - 1
        dut.s_dep_idle.value = (1 << self.ports) - 1
        dut.s_column_empty.value = (1 << (self.ports * self.ports)) - 1
        for _ in range(8):
            await self.step()
        dut.rst.value = 0


@cocotb.test()
async def test_tick_period(dut):
    """The head-of-line tick runs from the end of the reset, one every 1,024 cycles."""
    bench = ContainBench(dut, cocotb.RANDOM_SEED, 6 * TICK_CYCLES)
    await bench.start()
    await bench.reset()

    # Record the cycles after the reset in which the tick is high
    ticks = []
    for cycle in range(4 * TICK_CYCLES + 8):
        if int(dut.ctl_hol_tick.value):
            ticks.append(cycle)
        await bench.step()
    bench.log.info("tick: pulses at %s cycles after the reset", ticks)

    # Expect no tick before a full period and then one per period
    if not ticks or ticks[0] < TICK_CYCLES:
        bench.error(f"first tick at {ticks[:1]} cycles after the reset, expected a full "
                    f"period of {TICK_CYCLES} first")
    gaps = [later - earlier for earlier, later in zip(ticks, ticks[1:])]
    if len(ticks) < 3 or any(gap != TICK_CYCLES for gap in gaps):
        bench.error(f"tick gaps {gaps}, expected {TICK_CYCLES} each")
    bench.finish()
