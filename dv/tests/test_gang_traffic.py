"""Traffic set and throughput over gangs and ports."""

import cocotb

from fabric_env import FabricEnv, knob
from gang import LANES
from mcq_defs import MODE_FOUR, MODE_ONE
from model import class_count
from throughput import CREDIT_DELAY, TARGET
from traffic import sparse_masks, stream

ONE_GANG = 0b01
TWO_GANGS = 0b11

# Gang every other group beside ports, or every group. A build gangs only the
# groups it has, so at 8 ports these are ONE_GANG and TWO_GANGS. Every other
# group rather than the lower half puts a gang beside ports in each quarter of
# the switch, with ports on both sides of every gang's indices.
GANGS_AND_PORTS = 0x55
GANGS_ONLY = 0xFF


def endpoints(env):
    """Inputs and outputs as masks name them: the gang leaders and the ports."""
    return [port for port in range(env.num_ports)
            if not env.is_ganged(port) or port % LANES == 0]


def gang_leaders(env):
    return [port for port in endpoints(env) if env.is_ganged(port)]


def plain_ports(env):
    return [port for port in endpoints(env) if not env.is_ganged(port)]


def describe(env):
    return (f"gangs at {gang_leaders(env)}, ports {plain_ports(env)}, "
            f"{env.num_ports} physical ports")


async def ganged_env(dut, seed, groups, **kwargs):
    """Start the switch and gang the groups of the mask that the build has."""
    env = FabricEnv(dut, seed=seed, **kwargs)
    await env.start()
    present = (1 << (env.num_ports // LANES)) - 1
    if groups & ~present:
        env.log.info("gangs: groups %#x cut to the %d groups of the build, %#x", groups,
                     env.num_ports // LANES, groups & present)
    waited = await env.set_gangs(groups & present)
    env.log.info("gangs: %s, switched %d link cycles after the commit", describe(env), waited)
    return env


# Pick the output of an all-to-one case: the last gang or the last port
def single_output(env, pattern):
    ports = plain_ports(env)
    if pattern == "port" and ports:
        return ports[-1]
    return gang_leaders(env)[-1]


async def run_case(dut, seed, groups, sizes, pattern):
    env = await ganged_env(dut, seed, groups, credit_delay=8, egress_ready=0.8,
                           credit_ready=0.9, cycle_limit=60000)
    count = knob("MCQ_SET_PACKETS", 10)
    everyone = endpoints(env)
    if pattern == "all":
        destinations = everyone
    else:
        destinations = [single_output(env, pattern)]

    # Saturate every input, each with `count` packets
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, destinations, sizes, load=1.0, count=count))
    env.log.info("traffic set: %s sizes, every input to %s, %d packets per input",
                 sizes, destinations if pattern != "all" else "every output", count)
    await env.drain(limit=50000)
    env.finish()


@cocotb.test()
@cocotb.parametrize(sizes=["min", "max", "random"], pattern=["gang", "port", "all"])
async def test_gangs_and_ports(dut, sizes, pattern):
    seed = 3101 + 3 * ["min", "max", "random"].index(sizes) + ["gang", "port", "all"].index(pattern)
    await run_case(dut, seed, GANGS_AND_PORTS, sizes, pattern)


@cocotb.test()
@cocotb.parametrize(sizes=["min", "max", "random"], pattern=["gang", "all"])
async def test_gangs_only(dut, sizes, pattern):
    seed = 3121 + 2 * ["min", "max", "random"].index(sizes) + ["gang", "all"].index(pattern)
    await run_case(dut, seed, GANGS_ONLY, sizes, pattern)


def logical_mask(env, index_mask):
    """Turn a mask over the endpoint list into a mask over port indices."""
    everyone = endpoints(env)
    return sum(1 << port for position, port in enumerate(everyone) if (index_mask >> position) & 1)


def multicast_masks(env):
    """Masks over the endpoints, so that every mask names gangs by their leaders."""
    everyone = endpoints(env)
    masks = [sum(1 << port for port in everyone)]
    for leader in gang_leaders(env):
        masks += [(1 << leader) | (1 << port) for port in everyone if port != leader]
    masks += [logical_mask(env, mask)
              for mask in sparse_masks(env.rng, len(everyone), 6, fanout=(2, len(everyone)))]
    return masks


@cocotb.test()
@cocotb.parametrize(layout=["gangs_and_ports", "gangs_only"])
async def test_multicast(dut, layout):
    groups, seed = {"gangs_and_ports": (GANGS_AND_PORTS, 3132),
                    "gangs_only": (GANGS_ONLY, 3134)}[layout]
    env = await ganged_env(dut, seed, groups, credit_delay=8, egress_ready=0.8,
                           cycle_limit=60000)
    count = knob("MCQ_SET_PACKETS", 10)
    everyone = endpoints(env)
    masks = multicast_masks(env)
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=1.0, count=count,
                               masks=masks))
    env.log.info("multicast: %s, %d masks such as %s, %d packets per input", describe(env),
                 len(masks), [hex(mask) for mask in masks[:4]], count)
    await env.drain(limit=50000)
    copies = sum(len(packet.delivered) for packet in env.scoreboard.packets.values())
    env.log.info("multicast: %d copies delivered", copies)
    env.finish()


# Throughput against the ideal output-queued switch, gangs counted in beats
async def measure(dut, seed, name, groups, flows, sizes, load=1.0, mode=MODE_ONE):
    window = knob("MCQ_WINDOW", 20000)
    warmup = knob("MCQ_WARMUP", 2000)
    end = warmup + window
    env = await ganged_env(dut, seed, groups, mode=mode, credit_delay=CREDIT_DELAY,
                           cycle_limit=end + 40000)
    start = env.cycle
    env.window = (start + warmup, start + end)
    classes = class_count(mode)
    for src, destinations in flows(env).items():
        env.attach(src, stream(env, env.rng, src, destinations, sizes, load=load, start=start,
                               stop=start + end, classes=classes))
    env.log.info("%s: %s, %d classes, load %.2f, %d link cycles of warm-up, window of %d",
                 name, describe(env), classes, load, warmup, window)
    while env.cycle < start + end:
        await env.cycles(1000)
        env.log.info("%s: link cycle %d of %d", name, env.cycle - start, end)

    # Compare every output with the ideal switch, in beats at a gang and words at a port
    ratios = []
    for port in endpoints(env):
        offered = env.reference.words_in(port, *env.window)
        if not offered:
            continue
        seen = env.window_words[port]
        unit = "beats" if env.is_ganged(port) else "words"
        ratios.append((seen / offered, port, seen, offered, unit))
        env.log.info("%s: output %d delivered %d of %d offered %s (%.4f)", name, port, seen,
                     offered, unit, seen / offered)
    if not ratios:
        env.error(f"{name}: no output was offered any load in the window")
    else:
        worst = min(ratios)
        env.log.info("%s: worst output %d at %.4f, target %.2f", name, worst[1], worst[0], TARGET)
        if worst[0] < TARGET:
            env.error(f"{name}: output {worst[1]} delivered {worst[0]:.4f} of its offered "
                      f"{worst[4]}, target {TARGET}")

    # Report the data words that each gang output carried, pads left out
    for leader in gang_leaders(env):
        words = sum(packet.declared_words for packet in env.scoreboard.packets.values()
                    if env.window[0] <= packet.delivered.get(leader, -1) < env.window[1])
        env.log.info("%s: output gang %d carried %d packet words in %d link cycles, %.3f of "
                     "its word slots", name, leader, words, window, words / (LANES * window))
    await env.drain(limit=30000)
    env.finish()


def swap_gangs(env):
    leaders = gang_leaders(env)
    return {src: [leaders[(index + 1) % len(leaders)]] for index, src in enumerate(leaders)}


def fan_in_out(env):
    """Each gang paired with four ports: the ports into the gang, and the gang into the ports."""
    ports = plain_ports(env)
    flows = {}
    for index, leader in enumerate(gang_leaders(env)):
        four = ports[LANES * index:LANES * index + LANES]
        if len(four) < LANES:
            break
        flows.update({port: [leader] for port in four})
        flows[leader] = four
    return flows


def uniform(env):
    """Every input to every output, a gang drawn as often as its four lanes together."""
    everyone = endpoints(env)
    weighted = [port for port in everyone for _ in range(LANES if env.is_ganged(port) else 1)]
    return {src: weighted for src in everyone}


@cocotb.test()
async def test_gang_permutation_max(dut):
    await measure(dut, 3141, "gang permutation, 10-word packets", GANGS_ONLY, swap_gangs, "max")


@cocotb.test()
async def test_gang_permutation_random(dut):
    await measure(dut, 3142, "gang permutation, random sizes", GANGS_ONLY, swap_gangs,
                  "random")


@cocotb.test()
async def test_gang_fan_in_out(dut):
    await measure(dut, 3143, "ports into a gang and the gang into ports", GANGS_AND_PORTS,
                  fan_in_out, "random")


@cocotb.test()
async def test_gang_mixed_uniform(dut):
    await measure(dut, 3144, "gangs and ports, uniform unicast", GANGS_AND_PORTS, uniform,
                  "random", load=0.95, mode=MODE_FOUR)
