"""One-word packets leave back to back while packets wait."""

import cocotb

from fabric_env import FabricEnv, knob
from traffic import stream

# Words that can be in flight between ingress and egress without waiting
PIPELINE_WORDS = 24


def idle_while_waiting(env, port, accepted_by_cycle):
    """Count egress cycles without a word while more than PIPELINE_WORDS wait."""
    cycles = env.egress_cycles.get(port, [])
    if not cycles:
        return None, 0
    moved = set(cycles)
    idle = []
    delivered = 0
    for cycle in range(cycles[0], cycles[-1] + 1):
        if cycle in moved:
            delivered += 1
        elif accepted_by_cycle(cycle) - delivered > PIPELINE_WORDS:
            idle.append(cycle)
    return idle, len(cycles)


class IngressCounter:
    """Link cycles at which words of the watched flows entered the switch."""

    def __init__(self, env, packets):
        self.env = env
        self.packets = packets

    def __call__(self, cycle):
        return sum(1 for packet in self.packets
                   if packet.in_cycle is not None and packet.in_cycle <= cycle)


@cocotb.test()
async def test_one_word_burst(dut):
    env = FabricEnv(dut, seed=301, credit_delay=72, cycle_limit=40000)
    await env.start()
    count = knob("MCQ_BURST_PACKETS", 20)
    env.trace_egress.add(0)
    packets = []
    for src in range(env.num_ports):
        generator = list(stream(env, env.rng, src, [0], "one", load=1.0, count=count))
        packets.extend(generator)
        env.attach(src, iter(generator))
    env.log.info("one-word burst: %d packets from each of %d inputs to output 0",
                 count, env.num_ports)
    await env.drain(limit=30000)
    idle, words = idle_while_waiting(env, 0, IngressCounter(env, packets))
    env.log.info("one-word burst: %d words out, %d idle egress cycles while packets waited",
                 words, len(idle or []))
    if idle:
        env.error(f"output 0 idle at link cycles {idle[:10]} while packets waited")
    env.finish()


@cocotb.test()
async def test_one_xp_stream(dut):
    env = FabricEnv(dut, seed=302, credit_delay=72, cycle_limit=40000)
    await env.start()
    count = knob("MCQ_STREAM_PACKETS", 400)
    shift = 1 + env.rng.randrange(env.num_ports - 1)
    flows = {}

    # Hold egress so a backlog builds, then stream one word per link cycle
    for sink in env.sinks:
        sink.pause = True
    for src in range(env.num_ports):
        out = (src + shift) % env.num_ports
        env.trace_egress.add(out)
        generator = list(stream(env, env.rng, src, [out], "one", load=1.0, count=count))
        flows[out] = generator
        env.attach(src, iter(generator))
    env.log.info("one-crosspoint stream: input p to output p+%d, %d one-word packets each",
                 shift, count)
    await env.cycles(150)
    for sink in env.sinks:
        sink.pause = False
    await env.drain(limit=30000)
    worst = 0
    for out, packets in flows.items():
        idle, words = idle_while_waiting(env, out, IngressCounter(env, packets))
        worst = max(worst, len(idle or []))
        if idle:
            env.error(f"output {out} idle at link cycles {idle[:10]} while packets waited")
    env.log.info("one-crosspoint stream: worst output had %d idle cycles while packets waited", worst)
    env.finish()
