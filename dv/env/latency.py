"""First-word latency at the ports."""

from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from drain import commit_command
from fabric_env import CORE_PERIOD_PS
from mcq_regs import regs
from model import ident_of


class LatencyMonitor:
    """Times every packet from its first word in to its first word out, per output."""

    def __init__(self, env):
        self.env = env
        self.ports = env.num_ports
        self.first_in = {}
        self.first_out = {}
        self.in_open = [False] * self.ports
        self.out_open = [False] * self.ports
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    # Watch the first word of every packet on both sides
    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.link_clk)
        while True:
            await edge
            if self.env.in_reset:
                self.in_open = [False] * self.ports
                self.out_open = [False] * self.ports
                continue
            now = get_sim_time("ps")
            moved_in = int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
            if moved_in:
                last = int(dut.s_axis_tlast.value)
                for port in range(self.ports):
                    if not (moved_in >> port) & 1:
                        continue
                    if not self.in_open[port]:
                        word = int(getattr(dut, f"s_axis_p{port}_tdata").value)
                        self.first_in.setdefault(ident_of(word), now)
                    self.in_open[port] = not (last >> port) & 1
            moved_out = int(dut.m_axis_tvalid.value) & int(dut.m_axis_tready.value)
            if moved_out:
                last = int(dut.m_axis_tlast.value)
                for port in range(self.ports):
                    if not (moved_out >> port) & 1:
                        continue
                    if not self.out_open[port]:
                        word = int(getattr(dut, f"m_axis_p{port}_tdata").value)
                        self.first_out.setdefault((ident_of(word), port), now)
                    self.out_open[port] = not (last >> port) & 1

    def core_cycles(self, packet, port):
        """Core cycles from first word in to first word out, or None if either is missing."""
        start = self.first_in.get(packet.ident)
        end = self.first_out.get((packet.ident, port))
        if start is None or end is None:
            return None
        return (end - start) / CORE_PERIOD_PS


def summary(values, step=1):
    """Maximum, mean and a histogram in bins of `step` core cycles."""
    if not values:
        return "no samples"
    bins = Counter(int(value // step) * step for value in values)
    spread = ", ".join(f"{low}: {bins[low]}" for low in sorted(bins))
    return (f"{len(values)} samples, max {max(values):.1f}, mean {sum(values) / len(values):.1f} "
            f"core cycles, by core cycle {{{spread}}}")


def column_mode(threshold):
    """COL_MODE value, a threshold of None meaning store-and-forward."""
    cut = threshold is not None
    value = (int(cut) << regs.COL_MODE_CT_SHIFT) & regs.COL_MODE_CT_MASK
    return value | (((threshold or 1) << regs.COL_MODE_THR_SHIFT) & regs.COL_MODE_THR_MASK)


async def set_column(env, column, threshold=None, quanta=None):
    """Write a column's shadow registers and commit them."""
    await env.write_reg(regs.REG_COL_MODE(column), column_mode(threshold))
    if quanta is not None:
        value = sum((quantum << regs.COL_QUANTUM_SHIFT(cls)) & regs.COL_QUANTUM_MASK(cls)
                    for cls, quantum in enumerate(quanta))
        await env.write_reg(regs.REG_COL_QUANTA(column), value)
    await env.write_reg(regs.REG_COL_COMMIT, commit_command(column))
    env.model.set_column(column, threshold is not None, threshold)


async def set_columns(env, threshold=None, quanta=None):
    for column in range(env.num_ports):
        await set_column(env, column, threshold, quanta)
    pending = await env.read_reg(regs.REG_COL_PENDING)
    if pending:
        env.error(f"COL_PENDING reads {pending:#x} after the column commits")
