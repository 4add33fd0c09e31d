"""Row drain, repartition, commit checks and drain recovery."""

from collections import deque

import cocotb

from adapter import decode_credit
from drain import drain_row, link_idle
from fabric_env import FabricEnv, knob
from mcq_defs import MODE_FOUR, MODE_ONE, MODE_TWO
from model import DELIVER, OutputQueuedReference
from traffic import stream

TARGET = 0.99
CREDIT_DELAY = 72
LOAD = 0.95


class EpochWatch:
    """Credit tap that follows the mode and epoch of every row's good words."""

    def __init__(self, env):
        self.env = env
        self.seen = [None] * env.num_ports
        self.history = [[] for _ in range(env.num_ports)]

    def __call__(self, port, word, cycle):
        fields = decode_credit(word)
        if not fields["crc_ok"]:
            return word
        setting = (fields["mode"], fields["epoch"])
        if setting != self.seen[port]:
            if setting in self.history[port]:
                self.env.error(f"credit port {port}: mode {setting[0]} epoch {setting[1]} "
                               f"came back at link cycle {cycle}")
            self.seen[port] = setting
            self.history[port].append(setting)
        return word


def recorded(generator, sink):
    for packet in generator:
        sink.append(packet)
        yield packet


def clear_queues(adapter):
    adapter.voqs = {}
    adapter.order = deque()


async def repartition_under_load(dut, seed):
    """One row goes from one class to four and then to two while the others run."""
    env = FabricEnv(dut, seed=seed, credit_delay=CREDIT_DELAY, cycle_limit=200000)
    await env.start()
    ports = env.num_ports
    row = 3 % ports
    everyone = list(range(ports))
    others = [port for port in everyone if port != row]
    warmup = knob("MCQ_DRAIN_WARMUP", 1000)
    window = knob("MCQ_DRAIN_WINDOW", 4000)
    phase = window // 3
    watch = EpochWatch(env)
    env.credit_tap = watch

    # Run every row at load
    start = env.cycle
    stop = start + warmup + window
    offered = []
    for src in others:
        env.attach(src, recorded(stream(env, env.rng, src, everyone, "random", load=LOAD,
                                        start=start, stop=stop), offered))
    env.attach(row, stream(env, env.rng, row, everyone, "random", load=LOAD, start=start))
    env.window = (start + warmup, stop)
    env.window_skip = {row}
    env.log.info("repartition: %d rows at load %.2f, row %d to be drained, window %d link "
                 "cycles after %d of warm-up", len(others), LOAD, row, window, warmup)
    await env.cycles(warmup)

    # Repartition the row to four classes, then to two
    steps = [(MODE_FOUR, [32, 32, 32, 32], 4), (MODE_TWO, [64, 64], 2)]
    for mode, regions, classes in steps:
        env.generators[row] = None
        clear_queues(env.adapters[row])
        drain = await drain_row(env, row, mode, regions)
        env.log.info("repartition: row %d in mode %d after a drain of %d link cycles, "
                     "epoch %d", row, mode, drain.cycles, env.adapters[row].epoch)
        env.attach(row, stream(env, env.rng, row, everyone, "random", load=LOAD,
                               classes=classes, start=env.cycle))
        await env.cycles(phase)

    # Finish the window and stop the row
    while env.cycle < stop:
        await env.cycles(min(500, stop - env.cycle))
        env.log.info("repartition: link cycle %d of %d", env.cycle - start, warmup + window)
    env.generators[row] = None
    clear_queues(env.adapters[row])

    # Compare the other rows with the ideal output-queued switch on their own arrivals
    reference = OutputQueuedReference(ports)
    for packet in sorted(offered, key=lambda packet: packet.arrival):
        if env.model.predict(packet) == DELIVER:
            reference.arrive(packet, ports)
    ratios = []
    for port in everyone:
        want = reference.words_in(port, *env.window)
        if want:
            ratios.append((env.window_words[port] / want, port, env.window_words[port], want))
    worst = min(ratios)
    mean = sum(ratio for ratio, *_ in ratios) / len(ratios)
    env.log.info("repartition: other rows, worst output %d delivered %d of %d offered words "
                 "(%.4f), mean %.4f, target %.2f", worst[1], worst[2], worst[3], worst[0],
                 mean, TARGET)
    if worst[0] < TARGET:
        env.error(f"repartition: output {worst[1]} delivered {worst[0]:.4f} of the other "
                  f"rows' offered load through the drains, target {TARGET}")

    # Expect the row's words in the new setting and the others untouched
    final = (MODE_TWO, env.adapters[row].epoch)
    if watch.seen[row] != final:
        env.error(f"row {row}: last credit word in mode and epoch {watch.seen[row]}, "
                  f"expected {final}")
    for port in others:
        if watch.history[port] != [(MODE_ONE, 0)]:
            env.error(f"credit port {port}: settings {watch.history[port]}, expected one "
                      f"class and epoch 0 throughout")
    await env.drain(limit=20000)
    env.finish()


@cocotb.test(expect_fail=True)
async def test_repartition_load(dut):
    await repartition_under_load(dut, 1701)
