"""Row drain, repartition, commit checks and drain recovery."""

from collections import deque

import cocotb

from drain import SettingWatch, drain_row
from fabric_env import FabricEnv, knob
from mcq_defs import MODE_FOUR, MODE_ONE, MODE_TWO
from model import DELIVER, DRAIN_DISCARD, OutputQueuedReference
from traffic import stream

TARGET = 0.99
CREDIT_DELAY = 72
LOAD = 0.95


def recorded(generator, sink):
    for packet in generator:
        sink.append(packet)
        yield packet


async def release_later(env, port, cycles):
    await env.cycles(cycles)
    env.sinks[port].pause = False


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
    watch = SettingWatch(env)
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

    # Expect the row's words in each new setting in turn and the others untouched
    watch.expect(row, [(MODE_ONE, 0), (MODE_FOUR, 1), (MODE_TWO, 0)], "repartition")
    for port in others:
        watch.expect(port, [(MODE_ONE, 0)], "repartition")
    await env.drain(limit=20000)
    env.finish()


@cocotb.test(expect_fail=True)
async def test_repartition_load(dut):
    await repartition_under_load(dut, 1701)


@cocotb.test(expect_fail=True)
async def test_drain_discard_load(dut):
    env = FabricEnv(dut, seed=1702, credit_delay=CREDIT_DELAY, cycle_limit=100000)
    await env.start()
    ports = env.num_ports
    row = 5 % ports
    held = 9 % ports
    everyone = list(range(ports))
    length = knob("MCQ_DRAIN_WINDOW", 4000)
    watch = SettingWatch(env)
    env.credit_tap = watch

    # Run every row at load and hold one output so the row's packets wait there
    start = env.cycle
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=LOAD,
                               start=start, stop=start + length))
    await env.cycles(length // 4)
    env.sinks[held].pause = True
    await env.cycles(300)
    waiting = [packet for (src, port, _), flow in env.scoreboard.flows.items()
               if src == row and port == held for packet in flow]
    env.log.info("discard drain: output %d held with %d packets of row %d waiting for it",
                 held, len(waiting), row)

    # Drain the row with discard and release the output while it runs
    env.generators[row] = None
    timer = cocotb.start_soon(release_later(env, held, 200))
    result = await drain_row(env, row, discard=True)
    await timer
    env.log.info("discard drain: row %d drained in %d link cycles", row, result.cycles)
    env.attach(row, stream(env, env.rng, row, everyone, "random", load=LOAD,
                           start=env.cycle, stop=start + length))

    # Run out the traffic and count what the drain discarded
    await env.drain(limit=30000)
    discarded = sum(1 for packet in env.scoreboard.packets.values()
                    if packet.src == row and packet.outcome == DRAIN_DISCARD
                    for port in packet.outputs(ports) if port not in packet.delivered)
    sent = sum(1 for packet in env.scoreboard.packets.values()
               if packet.src == row and packet.outcome == DRAIN_DISCARD)
    env.log.info("discard drain: %d packets of row %d were in the switch at the drain, "
                 "%d copies discarded", sent, row, discarded)
    if not discarded:
        env.error(f"drain with discard of row {row} sent every packet, "
                  f"{len(waiting)} of them waiting for held output {held}")
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1)], "discard drain")
    env.finish()

