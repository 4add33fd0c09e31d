"""One group ganged on every plane beside single ports."""

import cocotb

from contain import ENABLE_RACE, classify_disable, write_enable
from gang import LANES, beats_of
from latency import set_columns
from mcq_defs import MAX_BYTES, MIN_BYTES, MODE_FOUR
from mcq_regs import regs
from model import words_of
from planes import PLANES, PlaneFabric, knob
from test_planes import fault_free, run_window
from test_planes_faults import CUT_THRESHOLD, FAULT_TIMEOUT, fault_cycles, wait_until

TARGET = 0.99

# Gang ports 4 to 7, so the leader's row is never the zero of an unstamped source field
GROUP = 1
LEADER = LANES * GROUP


def gang_test(function):
    """Register a test only where the build has single ports beside the gang."""
    ports = knob("MCQ_NUM_PORTS", 4)
    return cocotb.test()(function) if ports >= 2 * LANES and PLANES > 1 else function


def gang_share(ports):
    """Share of each input's unicast sent to the gang, so it and every port carry equal load.

    The gang's load is counted in beats and a port's in words, each against its
    own line rate, over the sizes of 32 to 320 bytes in 4-byte steps.
    """
    lengths = range(MIN_BYTES, MAX_BYTES + 1, 4)
    words = sum(words_of(length) for length in lengths)
    beats = sum(beats_of(words_of(length)) for length in lengths)
    return 1.0 / (1.0 + ports * beats / words)


def uniform_weights(fabric):
    everyone = fabric.endpoints()
    ports = len(everyone) - 1
    share = gang_share(ports)
    return everyone, [share if port == LEADER else (1.0 - share) / ports for port in everyone]


async def ganged_fabric(dut, seed, cycle_limit, **kwargs):
    fabric = PlaneFabric(dut, seed=seed, cycle_limit=cycle_limit, **kwargs)
    await fabric.start()
    await fabric.gang(GROUP)
    return fabric


def unit(fabric, port):
    return "beats" if fabric.is_ganged(port) else "words"


def compare(fabric, name, ports):
    """Released in order at each destination against the ideal output-queued switch."""
    worst = None
    for port in ports:
        offered = fabric.reference.words_in(port, *fabric.window) * fabric.planes
        if not offered:
            fabric.error(f"{name}: destination {port} was offered no load in the window")
            continue
        seen = fabric.window_words[port]
        ratio = seen / offered
        window = fabric.window[1] - fabric.window[0]
        fabric.log.info("%s: destination %d released %d of %.0f offered %s in order (%.4f), "
                        "%.3f %s per link cycle of %d", name, port, seen, offered,
                        unit(fabric, port), ratio, seen / window, unit(fabric, port), PLANES)
        if worst is None or ratio < worst[0]:
            worst = (ratio, port)
    if worst is not None:
        fabric.log.info("%s: worst destination %d at %.4f, target %.2f", name, worst[1],
                        worst[0], TARGET)
        if worst[0] < TARGET:
            fabric.error(f"{name}: destination {worst[1]} released {worst[0]:.4f} of its "
                         f"offered {unit(fabric, worst[1])}, target {TARGET}")


def check_gang_sources(fabric, name):
    """The gang sent on every plane, and its packets carried the leader's row as their source."""
    by_plane = [sum(1 for packet in fabric.sent.values()
                    if packet.src == LEADER and packet.plane == plane.index)
                for plane in fabric.plane]
    fabric.log.info("%s: gang %d sent %s packets by plane, %d headers from it carried source "
                    "field %d", name, LEADER, by_plane, fabric.gang_stamps, LEADER)
    if not fabric.gang_stamps or not all(by_plane):
        fabric.error(f"{name}: gang {LEADER} sent {by_plane} packets by plane, "
                     f"{fabric.gang_stamps} delivered")


@gang_test
async def test_planes_gang_flows(dut):
    """A port into the gang and the gang into a port, each at P times its own line rate."""
    warmup = knob("MCQ_WARMUP", 2000)
    window = knob("MCQ_WINDOW", 20000)
    fabric = await ganged_fabric(dut, 3531, warmup + window + 30000)
    ports = [port for port in fabric.endpoints() if port != LEADER]
    src, dst = fabric.rng.sample(ports, 2)
    name = f"port {src} into gang {LEADER} and gang {LEADER} into port {dst}"
    start = fabric.cycle
    stop = start + warmup + window
    fabric.attach(src, fabric.stream(src, [LEADER], 1.0, start, stop))
    fabric.attach(LEADER, fabric.stream(LEADER, [dst], 1.0, start, stop))
    await run_window(fabric, name, warmup, window)

    # The gang offers its port several times the port's rate, so drop what is left
    fabric.flush([src, LEADER])
    compare(fabric, name, [LEADER, dst])
    result = await fabric.finish()
    check_gang_sources(fabric, name)
    fault_free(fabric, name, result)


@gang_test
async def test_planes_gang_uniform(dut):
    """Uniform unicast at 95% of P times the line rate among the gang and the ports."""
    warmup = knob("MCQ_WARMUP", 2000)
    window = knob("MCQ_PLANE_WINDOW", 20000)
    fabric = await ganged_fabric(dut, 3532, warmup + window + 40000, mode=MODE_FOUR)
    everyone, weights = uniform_weights(fabric)
    name = f"uniform 95% of {PLANES} x line rate, four classes, gang {LEADER} beside ports"
    fabric.log.info("%s: destination shares %s", name,
                    ", ".join(f"{port} {weight:.3f}" for port, weight in zip(everyone, weights)))
    start = fabric.cycle
    for src in everyone:
        fabric.attach(src, fabric.stream(src, everyone, 0.95, start, start + warmup + window,
                                         classes=4, weights=weights))
    await run_window(fabric, name, warmup, window)
    compare(fabric, name, everyone)
    result = await fabric.finish()
    check_gang_sources(fabric, name)
    fault_free(fabric, name, result)


@gang_test
async def test_planes_gang_multicast(dut):
    """Multicast over the gang and the ports pinned to its plane beside sprayed unicast."""
    length = fault_cycles()
    fabric = await ganged_fabric(dut, 3533, length + 40000, mode=MODE_FOUR)
    everyone, weights = uniform_weights(fabric)
    name = "multicast pinned beside the gang"
    start = fabric.cycle
    for src in everyone:
        fabric.attach(src, fabric.stream(src, everyone, 0.6, start, start + length, classes=4,
                                         multicast=0.15, weights=weights))
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    gang_copies = sum(1 for packet in fabric.sent.values()
                      if bin(packet.mask).count("1") > 1 and LEADER in packet.delivered)
    from_gang = sum(1 for packet in fabric.sent.values()
                    if bin(packet.mask).count("1") > 1 and packet.src == LEADER
                    and packet.delivered)
    copies = sum(fabric.multicast_seen.values())
    fabric.log.info("%s: %d multicast copies delivered, by plane %s, %d of them at gang %d, "
                    "%d packets from it, %d out-of-order unicast arrivals", name, copies,
                    dict(fabric.multicast_seen), gang_copies, LEADER, from_gang,
                    result.out_of_order)
    check_gang_sources(fabric, name)
    if not gang_copies or not from_gang:
        fabric.error(f"{name}: {gang_copies} multicast copies reached the gang and {from_gang} "
                     f"packets came from it")
    fault_free(fabric, name, result)


@gang_test
async def test_planes_gang_output_disabled(dut):
    """The gang's output disabled on one plane under load, in cut-through columns."""
    length = fault_cycles()
    fabric = await ganged_fabric(dut, 3534, length + 40000, timeout=FAULT_TIMEOUT)
    for plane in fabric.plane:
        await set_columns(plane, CUT_THRESHOLD)
    everyone, weights = uniform_weights(fabric)
    name = "gang output disabled"
    start = fabric.cycle
    for src in everyone:
        fabric.attach(src, fabric.stream(src, everyone, 0.9, start, start + length,
                                         weights=weights))
    await wait_until(fabric, start + length // 3, name)

    # Clear the leader's bit on one plane, the members' bits being clear already
    plane = fabric.plane[fabric.rng.randrange(PLANES)]
    enables = plane.model.out_enable & ~(1 << LEADER)
    before, after = await write_enable(plane, regs.REG_OUT_ENABLE, enables)
    plane.model.out_enable = enables
    fabric.log.info("%s: output gang %d of plane %d disabled at link cycles %d to %d", name,
                    LEADER, plane.index, before, after)
    await fabric.cycles(ENABLE_RACE + 16)
    kept, raced = classify_disable(plane, LEADER, before, after)
    fabric.log.info("%s: %d packets written before the disable, %d raced it", name, kept, raced)
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    lost = fabric.losses[(plane.index, LEADER)]
    others = sum(count for (index, port), count in fabric.losses.items()
                 if (index, port) != (plane.index, LEADER))
    fabric.log.info("%s: %d copies lost at gang %d of plane %d, %d elsewhere, %d reorder "
                    "timeouts closing %d holes", name, lost, LEADER, plane.index, others,
                    result.timeouts, result.holes)
    check_gang_sources(fabric, name)
    if not lost:
        fabric.error(f"{name}: no packet was lost at the disabled output gang")
    if others:
        fabric.error(f"{name}: {others} copies lost away from the disabled output gang")
    assert not fabric.errors, fabric.errors[0]
