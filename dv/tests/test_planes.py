"""Plane spraying over several switches, with reorder at the destination."""

import cocotb

from mcq_defs import MODE_FOUR
from planes import PLANES, PlaneFabric, knob

TARGET = 0.99

# Uniform load at 2 planes runs under make measure only, to keep the suite short
FULL_RUN = PLANES == 4 or knob("MCQ_PLANE_FULL", 0)


def full_test(function):
    return cocotb.test()(function) if FULL_RUN else function


async def run_window(fabric, name, warmup, window):
    """Let the traffic run through warm-up and the measured window, reporting progress."""
    start = fabric.cycle
    fabric.window = (start + warmup, start + warmup + window)
    while fabric.cycle < start + warmup + window:
        await fabric.cycles(1000)
        fabric.log.info("%s: link cycle %d of %d, %d packets sent", name, fabric.cycle - start,
                        warmup + window, len(fabric.sent))


def compare(fabric, name, ports):
    """Words released in order at each destination against the ideal output-queued switch."""
    ratios = []
    for port in ports:
        offered = fabric.reference.words_in(port, *fabric.window) * fabric.planes
        if offered:
            ratios.append((fabric.window_words[port] / offered, port, fabric.window_words[port],
                           offered))
    worst = min(ratios)
    mean = sum(ratio for ratio, *_ in ratios) / len(ratios)
    fabric.log.info("%s: worst destination %d released %d of %.0f offered words in order "
                    "(%.4f), mean %.4f, target %.2f", name, worst[1], worst[2], worst[3],
                    worst[0], mean, TARGET)
    if worst[0] < TARGET:
        fabric.error(f"{name}: destination {worst[1]} released {worst[0]:.4f} of its offered "
                     f"load in order, target {TARGET}")
    return worst


def fault_free(fabric, name, result):
    if result.timeouts or result.holes or result.skipped:
        fabric.error(f"{name}: {result.timeouts} reorder timeouts, {result.holes} holes and "
                     f"{result.skipped} skipped packets in a fault-free run")
    if not result.out_of_order:
        fabric.error(f"{name}: no packet arrived out of order, so the reorder was not exercised")
    assert not fabric.errors, fabric.errors[0]


@cocotb.test()
async def test_planes_one_flow(dut):
    """One source to one destination in one class at P times the line rate."""
    warmup = knob("MCQ_WARMUP", 2000)
    window = knob("MCQ_WINDOW", 20000)
    fabric = PlaneFabric(dut, seed=3501, cycle_limit=warmup + window + 30000)
    await fabric.start()
    src, dst = fabric.rng.sample(range(fabric.num_ports), 2)
    name = f"one flow {src} to {dst} at {PLANES} x line rate"
    start = fabric.cycle
    fabric.attach(src, fabric.stream(src, [dst], 1.0, start, start + warmup + window))
    await run_window(fabric, name, warmup, window)
    compare(fabric, name, [dst])
    result = await fabric.finish()
    fault_free(fabric, name, result)


@full_test
async def test_planes_uniform(dut):
    """Uniform random unicast at 95% of P times the line rate in four classes."""
    warmup = knob("MCQ_WARMUP", 2000)
    window = knob("MCQ_PLANE_WINDOW", 20000)
    fabric = PlaneFabric(dut, seed=3502, mode=MODE_FOUR, cycle_limit=warmup + window + 40000)
    await fabric.start()
    everyone = list(range(fabric.num_ports))
    name = f"uniform 95% of {PLANES} x line rate, four classes"
    start = fabric.cycle
    for src in everyone:
        fabric.attach(src, fabric.stream(src, everyone, 0.95, start, start + warmup + window,
                                         classes=4))
    await run_window(fabric, name, warmup, window)
    compare(fabric, name, everyone)
    result = await fabric.finish()
    fault_free(fabric, name, result)
