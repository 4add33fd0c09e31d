"""Egress lanes of a gang on independent tready."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from fabric_env import knob
from gang import LANES
from test_gang_traffic import (ONE_GANG, TWO_GANGS, describe, endpoints, gang_leaders,
                               ganged_env, plain_ports)
from traffic import stream

# A lane held off lets the others run on until its own 16-word egress FIFO is full.
# The others may each keep a word of a started packet, which waits for its second.
EGRESS_FIFO = 16
LEAD_SLACK = 2


class LaneReady:
    """Drives the tready of every lane of the output gangs, each from its own draw."""

    def __init__(self, env, ready, seed):
        self.env = env
        self.ready = ready
        self.rng = random.Random(seed)
        self.lanes = [port for leader in gang_leaders(env) for port in range(leader, leader + LANES)]
        self.held = set()
        self.cycles = 0
        self.unequal = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.env.dut.link_clk)
        while True:
            await edge
            self.cycles += 1
            paused = {}
            for port in self.lanes:
                ready = self.ready[port % LANES] if isinstance(self.ready, list) else self.ready
                paused[port] = port in self.held or self.rng.random() >= ready
                self.env.sinks[port].pause = paused[port]
            for leader in gang_leaders(self.env):
                if len({paused[port] for port in range(leader, leader + LANES)}) > 1:
                    self.unequal += 1

    def stop(self):
        self.task.cancel()
        for port in self.lanes:
            self.env.sinks[port].pause = False


def free_lane_starts(env):
    """The lanes of a gang start apart once their tready differ."""
    for monitor in env.gang_egress.values():
        monitor.start_limit = None


async def run_random_ready(dut, seed, groups, ready, flows):
    env = await ganged_env(dut, seed, groups, credit_delay=8, cycle_limit=100000)
    free_lane_starts(env)
    length = knob("MCQ_EGRESS_CYCLES", 2000)
    start = env.cycle
    for src, destinations in flows(env).items():
        env.attach(src, stream(env, env.rng, src, destinations, "random", load=1.0, start=start,
                               stop=start + length))
    lanes = LaneReady(env, ready, seed + 7)
    env.log.info("egress: %s, lane tready drawn apart with %s, %d link cycles of full load",
                 describe(env), ready, length)
    await env.cycles(length)
    await env.drain(limit=30000)
    lanes.stop()
    for leader in gang_leaders(env):
        monitor = env.gang_egress[leader // LANES]
        env.log.info("egress: output gang %d sent %d packets with %d pads, widest lane start "
                     "spread %d ps", leader, monitor.packets, monitor.pads, monitor.widest_start)
        if not monitor.packets:
            env.error(f"output gang {leader} sent no packet")
    env.log.info("egress: lane tready differed within a gang in %d of %d link cycles, %d "
                 "egress gaps", lanes.unequal, lanes.cycles, env.egress_gaps)
    env.finish()


def gangs_to_gangs(env):
    everyone = endpoints(env)
    return {src: gang_leaders(env) for src in everyone}


@cocotb.test()
async def test_lanes_random_ready(dut):
    await run_random_ready(dut, 3401, TWO_GANGS, 0.7, gangs_to_gangs)


@cocotb.test()
async def test_lanes_uneven_ready(dut):
    await run_random_ready(dut, 3402, TWO_GANGS, [0.95, 0.5, 0.8, 0.3], gangs_to_gangs)


@cocotb.test()
async def test_ports_into_gang_random_ready(dut):
    await run_random_ready(dut, 3403, ONE_GANG, [0.6, 0.9, 0.4, 0.75], gangs_to_gangs)


@cocotb.test()
async def test_one_lane_held(dut):
    """Hold each lane in turn while the others run, then release it."""
    env = await ganged_env(dut, 3404, ONE_GANG, credit_delay=8, cycle_limit=100000)
    free_lane_starts(env)
    leader = gang_leaders(env)[0]
    sources = [src for src in endpoints(env) if src != leader] or [leader]
    lanes = LaneReady(env, 1.0, 3404)
    hold = knob("MCQ_LANE_HOLD", 300)

    for lane in range(LANES):
        port = leader + lane

        # Start from empty egress FIFOs with the lane held
        await env.drain(limit=8000, statistics=False)
        lanes.held = {port}
        moved = list(env.eg_words)
        for src in sources:
            for _ in range(6):
                env.offer(env.new_packet(src, 1 << leader, 0, env.rng.randrange(32, 321, 4)))
        await env.cycles(hold)

        # Expect the other lanes to have run ahead by the held lane's FIFO
        counts = [env.eg_words[leader + other] - moved[leader + other] for other in range(LANES)]
        lead = min(count for other, count in enumerate(counts) if other != lane) - counts[lane]
        env.log.info("egress: lane %d held for %d link cycles, words moved per lane %s, lead %d",
                     lane, hold, counts, lead)
        if counts[lane]:
            env.error(f"lane {lane} moved {counts[lane]} words while its tready was low")
        if lead < EGRESS_FIFO - LEAD_SLACK:
            env.error(f"lanes ran only {lead} words ahead of held lane {lane}, expected "
                      f"at least {EGRESS_FIFO - LEAD_SLACK} for its {EGRESS_FIFO}-word FIFO")
        lanes.held = set()

    # Send to the ports of the build too, so that every output is checked at the end
    for src in endpoints(env):
        for out in plain_ports(env):
            env.offer(env.new_packet(src, 1 << out, 0, env.rng.randrange(32, 321, 4)))
    await env.drain(limit=8000)
    lanes.stop()
    env.finish()
