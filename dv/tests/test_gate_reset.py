"""Reset from unknown state: every control output known once both resets are released."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from fabric_env import CORE_PERIOD_PS, LINK_PERIOD_PS

CONTROL_OUTPUTS = (
    "s_axis_tready",
    "m_axis_tvalid",
    "m_axis_tlast",
    "m_credit_tvalid",
    "s_apb_pready",
    "s_apb_pslverr",
    "irq",
)
RESET_CYCLES = 16
CHECK_CYCLES = 200


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_reset_known(dut):
    num_ports = int(os.environ.get("MCQ_NUM_PORTS", "32"))

    # Idle every input and hold both resets, leaving the design state unknown
    dut.core_rst_n.value = 0
    dut.link_rst_n.value = 0
    for port in range(num_ports):
        for name in ("tdata", "tvalid", "tlast", "tuser"):
            getattr(dut, f"s_axis_p{port}_{name}").value = 0
        getattr(dut, f"m_axis_p{port}_tready").value = 1
        getattr(dut, f"m_credit_p{port}_tready").value = 1
    for name in ("paddr", "psel", "penable", "pwrite", "pwdata", "pstrb", "pprot"):
        getattr(dut, f"s_apb_{name}").value = 0
    dut._log.info("reset: outputs unknown at time zero: %s", ", ".join(unknown_outputs(dut)))

    # Start both clocks out of phase
    Clock(dut.core_clk, CORE_PERIOD_PS, unit="ps").start()
    await Timer(LINK_PERIOD_PS // 3, unit="ps")
    Clock(dut.link_clk, LINK_PERIOD_PS, unit="ps").start()

    # Hold both resets, then release them together
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.link_clk)
    dut._log.info("reset: outputs unknown at the end of reset: %s",
                  ", ".join(unknown_outputs(dut)) or "none")
    dut.core_rst_n.value = 1
    dut.link_rst_n.value = 1

    # Check every control output between the clock edges after the release
    failures = []
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.link_clk)
        for name in unknown_outputs(dut):
            if len(failures) < 20:
                dut._log.error("reset: %s unknown %d link cycles after the release (%s)",
                               name, cycle + 1, getattr(dut, name).value)
            failures.append((cycle, name))
    dut._log.info("reset: checked %d outputs for %d link cycles after the release, %d unknown",
                  len(CONTROL_OUTPUTS), CHECK_CYCLES, len(failures))
    assert not failures, f"{len(failures)} unknown control outputs after reset"
