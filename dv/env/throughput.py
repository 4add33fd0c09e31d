"""Throughput measurement against the ideal output-queued reference."""

from fabric_env import FabricEnv, knob
from mcq_defs import MODE_ONE
from model import class_count
from traffic import stream

TARGET = 0.99
CREDIT_DELAY = 72


async def measure(dut, seed, name, destinations_of, sizes, load, mode=MODE_ONE, regions=None):
    window = knob("MCQ_WINDOW", 20000)
    warmup = knob("MCQ_WARMUP", 2000)
    end = warmup + window
    env = FabricEnv(dut, seed=seed, mode=mode, region_sizes=regions, credit_delay=CREDIT_DELAY,
                    cycle_limit=end + 30000)
    await env.start()
    classes = class_count(mode)
    start = env.cycle
    env.window = (start + warmup, start + end)
    for src in range(env.num_ports):
        destinations = destinations_of(src, env.num_ports)
        env.attach(src, stream(env, env.rng, src, destinations, sizes, load=load, start=start,
                               stop=start + end, classes=classes))
    env.log.info("%s: %d classes, %d link cycles of warm-up, window of %d link cycles", name,
                 classes, warmup, window)
    while env.cycle < start + end:
        await env.cycles(1000)
        env.log.info("%s: link cycle %d of %d", name, env.cycle - start, end)

    # Compare every output with the ideal output-queued switch
    ratios = []
    for port in range(env.num_ports):
        offered = env.reference.words_in(port, *env.window)
        if offered:
            ratios.append((env.window_words[port] / offered, port, env.window_words[port], offered))
    worst = min(ratios)
    mean = sum(ratio for ratio, *_ in ratios) / len(ratios)
    env.log.info("%s: worst output %d delivered %d of %d offered words (%.4f), mean %.4f, "
                 "target %.2f", name, worst[1], worst[2], worst[3], worst[0], mean, TARGET)
    for ratio, port, seen, offered in sorted(ratios)[:4]:
        env.log.info("%s: output %d %.4f (%d of %d)", name, port, ratio, seen, offered)
    if worst[0] < TARGET:
        env.error(f"{name}: output {worst[1]} delivered {worst[0]:.4f} of offered load, "
                  f"target {TARGET}")
    await env.drain(limit=20000)
    env.finish()


