"""Cut-through latency and column mode changes at the top level."""

import random

import cocotb

from fabric_env import LINK_PERIOD_PS, FabricEnv, knob
from latency import LatencyMonitor, set_column, set_columns, summary
from mcq_defs import MAX_BYTES
from mcq_regs import regs
from traffic import sparse_masks, stream

CUT_THROUGH_LIMIT = 30
LARGEST_THRESHOLD = regs.COL_MODE_THR_MASK >> regs.COL_MODE_THR_SHIFT


def shifts(ports, rounds):
    """Output offsets of the permutation rounds, spread evenly when fewer than all."""
    rounds = max(1, min(rounds, ports))
    return [(index * ports) // rounds for index in range(rounds)]


async def permutation_rounds(env, monitor, rounds, prepare=None):
    """One 10-word packet from every input per round, each round a permutation.

    prepare, when given, sees every packet before it is offered.
    """
    ports = env.num_ports
    samples = []
    offsets = shifts(ports, rounds)
    for index, shift in enumerate(offsets):
        packets = []
        for src in range(ports):
            packet = env.new_packet(src, 1 << ((src + shift) % ports), 0, MAX_BYTES)
            if prepare is not None:
                prepare(packet)
            env.offer(packet)
            packets.append(packet)

        # Compare the counters after the last round only, because a read of them at
        # 32 ports takes longer than a round
        await env.drain(limit=2000, statistics=index == len(offsets) - 1)

        # Time every pair of the round
        for packet in packets:
            out = packet.outputs(ports)[0]
            delay = monitor.core_cycles(packet, out)
            if delay is None:
                env.error(f"input {packet.src} to output {out}: first word not seen on both sides")
            else:
                samples.append((delay, packet.src, out))
    return samples


@cocotb.test()
async def test_cut_through_pairs(dut):
    # Size the watchdog by the rounds, each of which ends with a drain, and the
    # last of each setting with a statistics read of about 700 link cycles
    rounds = knob("MCQ_LATENCY_ROUNDS", 32)
    env = FabricEnv(dut, seed=601, credit_delay=8, cycle_limit=20000 + 3000 * rounds)
    await env.start()
    monitor = LatencyMonitor(env)
    settings = [("threshold 1", 1), (f"threshold {LARGEST_THRESHOLD}", LARGEST_THRESHOLD),
                ("store-and-forward", None)]

    # Run one setting alone when asked, by its position in the list
    only = knob("MCQ_LATENCY_SETTING", -1)
    if only >= 0:
        settings = settings[only:only + 1]
    worst = {}

    for name, threshold in settings:
        await set_columns(env, threshold)
        env.log.info("latency: %s, %d permutation rounds of 10-word packets", name,
                     len(shifts(env.num_ports, rounds)))
        samples = await permutation_rounds(env, monitor, rounds)
        delays = [delay for delay, _, _ in samples]
        env.log.info("latency: %s, %s", name, summary(delays))
        if samples:
            delay, src, out = max(samples)
            worst[name] = delay
            env.log.info("latency: %s, worst pair input %d to output %d, %.1f core cycles",
                         name, src, out, delay)

    # Compare the cut-through figure with its target
    env.log.info("latency: worst first word in to first word out, %s (target %d at threshold 1)",
                 ", ".join(f"{name} {delay:.1f}" for name, delay in worst.items()),
                 CUT_THROUGH_LIMIT)
    if worst.get("threshold 1", 0) > CUT_THROUGH_LIMIT:
        env.error(f"cut-through latency {worst['threshold 1']:.1f} core cycles, "
                  f"target {CUT_THROUGH_LIMIT}")
    monitor.stop()
    env.finish()


async def flip_columns(env, rng, stop, period):
    """Commit a random mode on a random column every `period` link cycles or less."""
    commits = 0
    while env.cycle < stop:
        await env.cycles(rng.randrange(period // 2, period + 1))
        column = rng.randrange(env.num_ports)
        threshold = rng.choice([None, None, 0, 1, 2, 5, 10, LARGEST_THRESHOLD])
        await set_column(env, column, threshold)
        commits += 1
    return commits


@cocotb.test()
async def test_mode_switch_under_load(dut):
    env = FabricEnv(dut, seed=602, credit_delay=24, cycle_limit=200000)
    await env.start()
    ports = env.num_ports
    length = knob("MCQ_SWITCH_CYCLES", 3000)
    rng = random.Random(602)

    # Start with a mix of cut-through and store-and-forward columns
    for column in range(ports):
        await set_column(env, column, rng.choice([None, 1, 4]))

    # Run random unicast and multicast while columns change mode
    start = env.cycle
    everyone = list(range(ports))
    masks = [1 << port for port in everyone] * 4 + sparse_masks(rng, ports, 8)
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.7, masks=masks,
                               start=start, stop=start + length))
    env.log.info("mode switch: %d link cycles of traffic, a column changes mode every "
                 "40 to 80 link cycles", length)
    commits = await flip_columns(env, rng, start + length, 80)
    await env.drain(limit=20000)
    env.log.info("mode switch: %d column commits, %d packets sent, %d copies delivered, "
                 "%d egress gaps", commits, env.scoreboard.sent, env.scoreboard.delivered,
                 env.egress_gaps)
    env.finish()


@cocotb.test()
@cocotb.parametrize(seed=[611, 612, 613, 614])
async def test_start_phase(dut, seed):
    env = FabricEnv(dut, seed=seed, credit_delay=8, cycle_limit=40000)
    phase = random.Random(seed).randrange(1, LINK_PERIOD_PS)
    await env.start()
    ports = env.num_ports
    await set_columns(env, 1)

    # Cut through from the first packet after reset
    length = knob("MCQ_PHASE_CYCLES", 600)
    start = env.cycle
    everyone = list(range(ports))
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.9,
                               start=start, stop=start + length))
    env.log.info("start phase: link clock started %d ps after the core clock, %d link cycles "
                 "of cut-through traffic", phase, length)
    await env.drain(limit=10000)
    env.log.info("start phase: %d packets, %d egress gaps", env.scoreboard.sent, env.egress_gaps)
    env.finish()
