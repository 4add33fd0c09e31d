# Drain unit tests

import cocotb

from unit_bench import Bench, get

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


@cocotb.test()
async def test_resume_cancels_drain(dut):
    """A resume before the row is empty cancels the drain, with discard or without."""
    bench = ContainBench(dut, cocotb.RANDOM_SEED, 4000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    everything = (1 << (ports * ports)) - 1

    async def command(row, discard=False, resume=False):
        dut.s_drain_go.value = 1
        dut.s_drain_row.value = row
        dut.s_drain_discard.value = int(discard)
        dut.s_drain_resume.value = int(resume)
        await bench.step()
        dut.s_drain_go.value = 0
        dut.s_drain_discard.value = 0
        dut.s_drain_resume.value = 0

    async def expect_quiet(row, cycles, why):
        for _ in range(cycles):
            for name in ("ctl_row_hold", "ctl_row_apply", "evt_drain_done"):
                if (get(getattr(dut, name)) >> row) & 1:
                    bench.error(f"row {row}: {name} high {why}")
                    return
            await bench.step()

    for row, discard in ((1 % ports, True), (2 % ports, False)):
        # Keep one crosspoint of the row busy and start the drain once the
        # empty flags have passed the unit's two reduction stages
        column = bench.rng.randrange(ports)
        dut.s_column_empty.value = everything & ~(1 << (column * ports + row))
        for _ in range(4):
            await bench.step()
        await command(row, discard=discard)
        await expect_quiet(row, 100, "while the row still holds a packet")

        # Resume before the row empties, then let it empty
        await command(row, resume=True)
        await bench.step()
        if (get(dut.ctl_row_discard) >> row) & 1:
            bench.error(f"row {row}: discard still high after the resume")
        dut.s_column_empty.value = everything
        await expect_quiet(row, 200, "after the resume cancelled the drain")
        bench.log.info("resume: row %d drain%s cancelled with crosspoint %d busy", row,
                       " with discard" if discard else "", column)

    # Expect a later drain of the same row to end normally
    row = 2 % ports
    await command(row)
    ended = False
    for _ in range(400):
        if (get(dut.evt_drain_done) >> row) & 1:
            ended = True
            break
        await bench.step()
    if not ended:
        bench.error(f"row {row}: drain of an empty row did not end within 400 cycles")
    bench.finish()
