"""Unloaded cut-through latency from input gangs."""

import os

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from fabric_env import CORE_PERIOD_PS, FabricEnv, knob
from gang import LANES
from latency import set_columns, summary
from test_gang_traffic import GANGS_ONLY, ONE_GANG, describe, endpoints, gang_leaders

CUT_THROUGH_LIMIT = 30
SKEWS = [[0, 0, 0, 0], [0, 4, 2, 1], [4, 0, 0, 0], [0, 0, 0, 4], [2, 4, 0, 3]]
LENGTHS = [32, 128, 160, 256, 288, 320]

# Layouts for the gang-to-port pairs. At 32 ports each bit of the group index
# gangs the groups with the bit clear and then those with it set, so every
# group is an input gang once beside every other group's ports.
PORT_LAYOUTS = {8: [ONE_GANG], 32: [0x55, 0xAA, 0x33, 0xCC, 0x0F, 0xF0]}

# Link cycles allowed per timed packet and for each gang switch
PACKET_CYCLES = 400
SWITCH_CYCLES = 4000


class GangTimer:
    """Times one packet: from the last lane's first word in to the first word out."""

    def __init__(self, env, rows, lanes_out):
        self.env = env
        self.rows = list(rows)
        self.outs = list(lanes_out)
        self.first_in = {}
        self.first_out = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.link_clk)
        while self.first_out is None:
            await edge
            now = get_sim_time("ps")
            accepted = int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
            for row in self.rows:
                if (accepted >> row) & 1 and row not in self.first_in:
                    self.first_in[row] = now
            moved = int(dut.m_axis_tvalid.value) & int(dut.m_axis_tready.value)
            if any((moved >> port) & 1 for port in self.outs) and len(self.first_in) == len(self.rows):
                self.first_out = now

    def core_cycles(self):
        if self.first_out is None or len(self.first_in) != len(self.rows):
            return None
        return (self.first_out - max(self.first_in.values())) / CORE_PERIOD_PS


def batches(pairs, together):
    """Groups of pairs sent at once, no two sharing an input or an output."""
    if not together:
        return [[pair] for pair in pairs]
    left = list(pairs)
    groups = []
    while left:
        batch = []
        rest = []
        for src, out in left:
            if any(src == other_src or out == other_out for other_src, other_out in batch):
                rest.append((src, out))
            else:
                batch.append((src, out))
        groups.append(batch)
        left = rest
    return groups


async def time_pairs(env, pairs, rounds, together=False):
    """Send one packet per pair of a batch and time it, lanes skewed in turn."""
    samples = []
    for index in range(rounds):
        skew = SKEWS[index % len(SKEWS)]
        for leader in gang_leaders(env):
            env.set_lane_skew(leader // LANES, skew)
        for batch in batches(pairs, together):
            timers = []
            for src, out in batch:
                length = LENGTHS[(index + out) % len(LENGTHS)]
                packet = env.new_packet(src, 1 << out, 0, length)
                outs = range(out, out + LANES) if env.is_ganged(out) else [out]
                timers.append((src, out, length, GangTimer(env, range(src, src + LANES), outs)))
                env.offer(packet)
            await env.drain(limit=2000, statistics=False)
            for src, out, length, timer in timers:
                delay = timer.core_cycles()
                if delay is None:
                    env.error(f"gang {src} to output {out}: words not seen on both sides")
                    timer.task.cancel()
                    continue
                samples.append((delay, src, out, tuple(skew), length, env.is_ganged(out)))
    return samples


async def run_latency(dut, seed, layouts, label):
    rounds = knob("MCQ_LATENCY_ROUNDS", 8)
    env = FabricEnv(dut, seed=seed, credit_delay=8, cycle_limit=40000 + 4000 * rounds)
    await env.start()

    # Commit cut-through before ganging, because a member column takes no commit while ganged
    await set_columns(env, 1)
    present = (1 << (env.num_ports // LANES)) - 1

    # Time pairs with distinct inputs and outputs together past 8 ports, and
    # give each pair one round per skew there, because every pair at 32 ports
    # in 32 rounds would take most of a day
    together = env.num_ports > 2 * LANES
    if together:
        rounds = min(rounds, len(SKEWS))
    samples = []
    timed = set()
    for groups in layouts:
        await env.set_gangs(groups & present)

        # Time the pairs that no earlier layout has timed
        pairs = [(src, out) for src in gang_leaders(env) for out in endpoints(env)
                 if (src, out, env.is_ganged(out)) not in timed]
        timed.update((src, out, env.is_ganged(out)) for src, out in pairs)
        env.cycle_limit = max(env.cycle_limit,
                              env.cycle + SWITCH_CYCLES + PACKET_CYCLES * rounds * len(pairs))
        env.log.info("latency: %s, %s, %d pairs %s, %d rounds with skews %s", label,
                     describe(env), len(pairs), pairs, rounds, SKEWS[:rounds])
        samples += await time_pairs(env, pairs, rounds, together)
        env.log.info("latency: %d pairs timed so far, %d samples", len(timed), len(samples))
    await env.drain(limit=2000)

    # Report by kind of output and by skew, and compare the worst with the target
    for kind, chosen in (("to gangs", [s for s in samples if s[5]]),
                         ("to ports", [s for s in samples if not s[5]])):
        if chosen:
            env.log.info("latency: %s, %d pairs, %s", kind,
                         len({(s[1], s[2]) for s in chosen}), summary([s[0] for s in chosen]))
    for skew in SKEWS:
        chosen = [s[0] for s in samples if s[3] == tuple(skew)]
        if chosen:
            env.log.info("latency: lanes skewed %s, %s", skew, summary(chosen))
    if not samples:
        env.error("latency: no packet timed")
    else:
        delay, src, out, skew, length, _ = max(samples)
        env.log.info("latency: worst gang %d to output %d, %d bytes, skew %s, %.1f core cycles "
                     "(target %d)", src, out, length, list(skew), delay, CUT_THROUGH_LIMIT)
        for delay, src, out, skew, length, _ in samples:
            if delay > CUT_THROUGH_LIMIT:
                env.error(f"gang {src} to output {out}, {length} bytes, skew {list(skew)}: "
                          f"{delay:.1f} core cycles, target {CUT_THROUGH_LIMIT}")
    env.finish()


@cocotb.test()
async def test_gang_to_gang(dut):
    await run_latency(dut, 3501, [GANGS_ONLY], "gang to gang")


@cocotb.test()
async def test_gang_to_port(dut):
    await run_latency(dut, 3502, PORT_LAYOUTS[int(os.environ.get("MCQ_NUM_PORTS", "32"))],
                      "gang to gang and to ports")
