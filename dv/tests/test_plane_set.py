"""Traffic set and cut-through pairs with the plane check and source stamping on."""

import cocotb

from fabric_env import FabricEnv, knob
from latency import LatencyMonitor, set_columns, summary
from test_latency import CUT_THROUGH_LIMIT, permutation_rounds, shifts
from traffic import stream

PLANE = 3


async def plane_on(env):
    """Check plane 3 and stamp every header, with every packet sent on plane 3."""
    env.plane = PLANE
    await env.commit_plane(PLANE, True, True)


def expect_stamped(env):
    copies = env.scoreboard.delivered
    env.log.info("plane set: %d copies delivered, %d stamped headers", copies,
                 env.scoreboard.stamped)
    if env.scoreboard.stamped != copies:
        env.error(f"plane set: {env.scoreboard.stamped} stamped headers of {copies} copies")


@cocotb.test()
async def test_plane_traffic_set(dut):
    """Every case of the traffic set in one run, the counters compared once at the end."""
    env = FabricEnv(dut, seed=4201, credit_delay=8, egress_ready=0.8, credit_ready=0.9,
                    cycle_limit=60000)
    await env.start()
    await plane_on(env)
    count = knob("MCQ_PLANE_SET_PACKETS", 1)
    everyone = list(range(env.num_ports))

    # Saturate every input with `count` packets per case, each case drained before the next
    for sizes in ("min", "max", "random"):
        for pattern in ("one", "all"):
            destinations = [0] if pattern == "one" else everyone
            for src in everyone:
                env.attach(src, stream(env, env.rng, src, destinations, sizes, load=1.0,
                                       count=count))
            env.log.info("plane set: %s sizes, all inputs to %s, %d packets per input", sizes,
                         "output 0" if pattern == "one" else "all outputs", count)
            await env.drain(limit=50000, statistics=False)
    await env.check_statistics()
    expect_stamped(env)
    env.finish()


@cocotb.test()
async def test_plane_cut_through_pairs(dut):
    rounds = knob("MCQ_LATENCY_ROUNDS", 8)
    env = FabricEnv(dut, seed=4211, credit_delay=8, cycle_limit=20000 + 3000 * rounds)
    await env.start()
    await plane_on(env)
    monitor = LatencyMonitor(env)

    # Time every pair at threshold 1, the setting of the latency target
    await set_columns(env, 1)
    env.log.info("plane latency: threshold 1, %d permutation rounds of 10-word packets",
                 len(shifts(env.num_ports, rounds)))
    samples = await permutation_rounds(env, monitor, rounds)
    delays = [delay for delay, _, _ in samples]
    env.log.info("plane latency: %s", summary(delays))
    if samples:
        delay, src, out = max(samples)
        env.log.info("plane latency: worst pair input %d to output %d, %.1f core cycles "
                     "(target %d)", src, out, delay, CUT_THROUGH_LIMIT)
        if delay > CUT_THROUGH_LIMIT:
            env.error(f"cut-through latency {delay:.1f} core cycles with stamping on, "
                      f"target {CUT_THROUGH_LIMIT}")
    else:
        env.error("plane latency: no pair timed")
    expect_stamped(env)
    monitor.stop()
    env.finish()
