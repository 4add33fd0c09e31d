"""Multicast with random masks, and every input to every output."""

import cocotb

from fabric_env import FabricEnv, knob
from traffic import stream


@cocotb.test()
async def test_random_masks(dut):
    env = FabricEnv(dut, seed=201, credit_delay=8, egress_ready=0.8, credit_ready=0.9,
                    cycle_limit=60000)
    await env.start()
    everyone = (1 << env.num_ports) - 1
    masks = [env.rng.randrange(1, everyone + 1) for _ in range(64)]
    count = knob("MCQ_MCAST_PACKETS", 8)
    for src in range(env.num_ports):
        env.attach(src, stream(env, env.rng, src, None, "random", load=1.0, count=count,
                               masks=masks))
    env.log.info("multicast: %d random masks, %d packets per input", len(masks), count)
    await env.drain(limit=50000)
    env.finish()


@cocotb.test()
async def test_broadcast(dut):
    env = FabricEnv(dut, seed=202, credit_delay=8, egress_ready=0.9, credit_ready=0.9,
                    cycle_limit=60000)
    await env.start()
    everyone = (1 << env.num_ports) - 1
    count = knob("MCQ_MCAST_PACKETS", 8)
    for src in range(env.num_ports):
        env.attach(src, stream(env, env.rng, src, None, "random", load=1.0, count=count,
                               masks=[everyone]))
    env.log.info("broadcast: every input to every output, %d packets per input", count)
    await env.drain(limit=50000)
    env.finish()
