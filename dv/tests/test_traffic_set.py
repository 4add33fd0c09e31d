"""Traffic set of the reference switch chip: minimum, maximum and random sizes."""

import cocotb

from fabric_env import FabricEnv, knob
from traffic import stream


async def run_case(dut, seed, sizes, pattern):
    env = FabricEnv(dut, seed=seed, credit_delay=8, egress_ready=0.8, credit_ready=0.9,
                    cycle_limit=60000)
    await env.start()
    count = knob("MCQ_SET_PACKETS", 10)
    everyone = list(range(env.num_ports))

    # Saturate every input, each with `count` packets
    for src in everyone:
        destinations = [0] if pattern == "one" else everyone
        env.attach(src, stream(env, env.rng, src, destinations, sizes, load=1.0, count=count))
    env.log.info("traffic set: %s sizes, all inputs to %s, %d packets per input",
                 sizes, "output 0" if pattern == "one" else "all outputs", count)
    await env.drain(limit=50000)
    env.finish()


@cocotb.test()
async def test_min_to_one(dut):
    await run_case(dut, 101, "min", "one")


@cocotb.test()
async def test_max_to_one(dut):
    await run_case(dut, 102, "max", "one")


@cocotb.test()
async def test_random_to_one(dut):
    await run_case(dut, 103, "random", "one")


@cocotb.test()
async def test_min_to_all(dut):
    await run_case(dut, 104, "min", "all")


@cocotb.test()
async def test_max_to_all(dut):
    await run_case(dut, 105, "max", "all")


@cocotb.test()
async def test_random_to_all(dut):
    await run_case(dut, 106, "random", "all")
