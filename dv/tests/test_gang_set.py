"""Traffic set and multicast over gangs in one run per layout."""

import cocotb

from fabric_env import knob
from test_gang_traffic import (GANGS_AND_PORTS, GANGS_ONLY, describe, endpoints, ganged_env,
                               multicast_masks, plain_ports, single_output)
from traffic import stream

SIZES = ["min", "max", "random"]


async def run_set(dut, seed, groups):
    """Every case of the traffic set, then multicast, each drained before the next."""
    env = await ganged_env(dut, seed, groups, credit_delay=8, egress_ready=0.8,
                           credit_ready=0.9, cycle_limit=60000)
    count = knob("MCQ_SET_PACKETS", 2)
    everyone = endpoints(env)
    patterns = ["gang", "port", "all"] if plain_ports(env) else ["gang", "all"]
    env.log.info("gang set: %s, %d packets per input and case", describe(env), count)

    # Saturate every input, to one output and then to all of them, for each size
    for sizes in SIZES:
        for pattern in patterns:
            destinations = everyone if pattern == "all" else [single_output(env, pattern)]
            for src in everyone:
                env.attach(src, stream(env, env.rng, src, destinations, sizes, load=1.0,
                                       count=count))
            env.log.info("gang set: %s sizes, every input to %s", sizes,
                         destinations if pattern != "all" else "every output")
            await env.drain(limit=20000, statistics=False)

    # Send multicast across gangs and ports, then compare the counters once
    masks = multicast_masks(env)
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=1.0, count=count,
                               masks=masks))
    env.log.info("gang set: multicast, %d masks such as %s", len(masks),
                 [hex(mask) for mask in masks[:4]])
    await env.drain(limit=20000)
    copies = sum(len(packet.delivered) for packet in env.scoreboard.packets.values())
    env.log.info("gang set: %d packets, %d copies delivered", len(env.scoreboard.packets), copies)
    env.finish()


@cocotb.test()
async def test_set_gangs_and_ports(dut):
    await run_set(dut, 3151, GANGS_AND_PORTS)


@cocotb.test()
async def test_set_gangs_only(dut):
    await run_set(dut, 3152, GANGS_ONLY)
