# Clock, reset and watchdog for the unit benches

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CORE_PERIOD_PS = 2222


class CheckError(AssertionError):
    pass


class Bench:
    """Cycle loop that samples outputs and drives inputs at the falling edge."""

    def __init__(self, dut, seed, max_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.max_cycles = max_cycles
        self.errors = []
        self.log = dut._log

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CORE_PERIOD_PS, unit="ps").start())
        await FallingEdge(self.dut.clk)

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > self.max_cycles:
            raise CheckError(f"watchdog: test still running after {self.max_cycles} cycles")

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.errors.append(message)
        self.log.error(message)
        if len(self.errors) >= 20:
            raise CheckError("too many errors, first: " + self.errors[0])

    def finish(self):
        if self.errors:
            raise CheckError(f"{len(self.errors)} errors, first: {self.errors[0]}")
        self.log.info("passed after %d cycles", self.cycle)


def get(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


async def rising(dut):
    await RisingEdge(dut.clk)
