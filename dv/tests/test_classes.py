"""Classes at the top level: byte-deficit shares, the class 0 bound and row modes."""

import random
from bisect import bisect_left, bisect_right

import cocotb

from credit_tap import run_loss
from drain import set_row_modes
from fabric_env import FabricEnv, knob
from latency import LatencyMonitor, set_column, summary
from mcq_defs import MODE_FOUR, MODE_ONE, MODE_TWO
from model import class_count
from traffic import flush_queues, send_first, sparse_masks, stream

CLASS0_LIMIT = 52
SHARE_TOLERANCE = 0.03
QUANTA = [1, 20, 40, 80]
LARGE_QUANTA = [1, 60, 120, 240]
OVERLOAD = 1.5
FOUR_REGIONS = [20, 36, 36, 36]
CREDIT_DELAY = 72


def bytes_by_class(env, port, first, last):
    """Bytes of each class that left `port` with their last word inside the window."""
    totals = [0] * 4
    for packet in env.scoreboard.packets.values():
        when = packet.delivered.get(port)
        if when is not None and first <= when < last:
            totals[packet.cls] += packet.length
    return totals


def overtaken(env, monitor, out):
    """Most packets of classes 1 to 3 that started at `out` while a class 0 packet waited."""
    starts = sorted(when for (ident, port), when in monitor.first_out.items() if port == out
                    and env.scoreboard.packets[ident].cls != 0)
    worst = 0
    for packet in env.scoreboard.packets.values():
        if packet.cls != 0 or (packet.ident, out) not in monitor.first_out:
            continue
        begin = monitor.first_in.get(packet.ident)
        end = monitor.first_out[(packet.ident, out)]
        if begin is not None:
            worst = max(worst, bisect_left(starts, end) - bisect_right(starts, begin))
    return worst


async def byte_shares(dut, seed, quanta):
    """Overload one output with classes 1 to 3 and compare their bytes with the quanta."""
    env = FabricEnv(dut, seed=seed, mode=MODE_FOUR, region_sizes=FOUR_REGIONS,
                    credit_delay=CREDIT_DELAY, cycle_limit=100000)
    await env.start()
    monitor = LatencyMonitor(env)
    ports = env.num_ports
    out = 0
    senders = list(range(1, min(ports, 7)))
    prober = 0
    await set_column(env, out, 1, quanta)
    warmup = knob("MCQ_SHARE_WARMUP", 1000)
    window = knob("MCQ_SHARE_CYCLES", 6000)

    # Offer each of classes 1 to 3 half as much again as its quantum share
    start = env.cycle
    end = start + warmup + window
    weighted = [cls for cls in (1, 2, 3) for _ in range(quanta[cls] // quanta[1])]
    load = OVERLOAD / len(senders)
    for src in senders:
        env.attach(src, stream(env, env.rng, src, [out], "random", load=load, start=start,
                               stop=end, classes=weighted))
    env.attach(prober, stream(env, env.rng, prober, [out], "random", load=0.02, start=start,
                              stop=end, classes=[0]))
    env.log.info("shares: inputs %s offer output %d %.1f times its rate in classes 1 to 3, "
                 "quanta %s, input %d sends class 0 at 2%% load, window %d link cycles after %d",
                 senders, out, OVERLOAD, quanta[1:], prober, window, warmup)
    while env.cycle < end:
        await env.cycles(1000)
        env.log.info("shares: link cycle %d of %d", env.cycle - start, end - start)

    # Drop what the adapters still hold, and let the switch empty
    flush_queues(env, senders)
    await env.drain(limit=20000)

    # Compare the byte shares with the quanta
    totals = bytes_by_class(env, out, start + warmup, end)
    shared = sum(totals[1:])
    weights = sum(quanta[1:])
    env.log.info("shares: bytes by class %s in the window", totals)
    for cls in (1, 2, 3):
        share = totals[cls] / shared if shared else 0.0
        ideal = quanta[cls] / weights
        env.log.info("shares: class %d has %.4f of the bytes, quantum share %.4f (ratio %.4f)",
                     cls, share, ideal, share / ideal)
        if abs(share / ideal - 1.0) > SHARE_TOLERANCE:
            env.error(f"class {cls} took {share:.4f} of the bytes of classes 1 to 3, "
                      f"quantum share {ideal:.4f}")

    # Class 0 goes ahead at the next packet boundary
    delays = [monitor.core_cycles(packet, out) for packet in env.scoreboard.packets.values()
              if packet.cls == 0 and out in packet.delivered]
    delays = [delay for delay in delays if delay is not None]
    env.log.info("shares: class 0 first word in to first word out, %s", summary(delays))
    env.log.info("shares: at most %d packets of other classes started at output %d between "
                 "a class 0 packet's first word in and its first word out",
                 overtaken(env, monitor, out), out)
    if not delays:
        env.error("no class 0 packet reached the output")
    elif max(delays) > CLASS0_LIMIT:
        env.error(f"class 0 took {max(delays):.1f} core cycles, limit {CLASS0_LIMIT}")
    monitor.stop()
    env.finish()


@cocotb.test()
async def test_byte_shares(dut):
    await byte_shares(dut, 701, QUANTA)


@cocotb.test()
async def test_byte_shares_large(dut):
    await byte_shares(dut, 707, LARGE_QUANTA)


def prepared(packets, prepare):
    for packet in packets:
        if prepare is not None:
            prepare(packet)
        yield packet


async def class0_probes(env, monitor, rng, prepare=None):
    """Probe every output with class 0 while classes 1 to 3 load it, and check the bound.

    prepare, when given, sees every packet of the load and every probe
    before it is offered. Returns the probes as (packet, output) and their
    delays in core cycles.
    """
    ports = env.num_ports
    everyone = list(range(ports))
    probes = knob("MCQ_PROBES", 300)

    # Load every output from every input with classes 1 to 3
    start = env.cycle
    for src in everyone:
        env.attach(src, prepared(stream(env, env.rng, src, everyone, "random", load=1.0,
                                        start=start, classes=[1, 2, 3]), prepare))
    await env.cycles(knob("MCQ_PROBE_WARMUP", 500))

    # Probe each output with one class 0 packet at a time from a random input
    waiting = {}
    sent = []
    reported = 0
    while len(sent) < probes or waiting:
        for out in everyone:
            packet = waiting.get(out)
            if packet is not None and out in packet.delivered:
                del waiting[out]
                packet = None
            if packet is None and len(sent) < probes:
                packet = env.new_packet(rng.randrange(ports), 1 << out, 0,
                                        rng.randrange(32, 321, 4), arrival=env.cycle)
                if prepare is not None:
                    prepare(packet)
                send_first(env, packet)
                waiting[out] = packet
                sent.append((packet, out))
        await env.cycles(4)
        if len(sent) >= reported + 100:
            reported = len(sent) - len(sent) % 100
            env.log.info("class 0: %d probes sent by link cycle %d", len(sent), env.cycle - start)
        if env.cycle - start > 100000:
            env.error(f"{len(waiting)} class 0 probes still waiting")
            break
    env.log.info("class 0: %d probes delivered by link cycle %d", len(sent), env.cycle - start)

    # Stop the load, then check every probe against the bound
    flush_queues(env, everyone)
    await env.drain(limit=30000)
    delays = []
    for packet, out in sent:
        delay = monitor.core_cycles(packet, out)
        if delay is None:
            env.error(f"class 0 probe {packet.ident} to output {out} was not timed")
            continue
        delays.append(delay)
        if delay > CLASS0_LIMIT:
            env.error(f"class 0 probe {packet.ident} from input {packet.src} to output {out} "
                      f"took {delay:.1f} core cycles, limit {CLASS0_LIMIT}")
    env.log.info("class 0: %s (limit %d)", summary(delays), CLASS0_LIMIT)
    return sent, delays


@cocotb.test()
async def test_class0_bound(dut):
    env = FabricEnv(dut, seed=702, mode=MODE_FOUR, region_sizes=FOUR_REGIONS,
                    credit_delay=CREDIT_DELAY, cycle_limit=200000)
    await env.start()
    monitor = LatencyMonitor(env)
    await class0_probes(env, monitor, random.Random(702))
    monitor.stop()
    env.finish()


async def mixed_traffic(env, name, length):
    """Unicast and multicast on every input, in the classes of its row."""
    ports = env.num_ports
    everyone = list(range(ports))
    masks = [1 << port for port in everyone] * 4 + sparse_masks(env.rng, ports, 8)
    start = env.cycle
    for src in everyone:
        classes = class_count(env.model.row_modes[src])
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.7, masks=masks,
                               start=start, stop=start + length, classes=classes))
    env.log.info("%s: %d link cycles of unicast and multicast", name, length)
    while env.cycle < start + length:
        await env.cycles(1000)
        env.log.info("%s: link cycle %d of %d, %d packets sent", name, env.cycle - start,
                     length, env.scoreboard.sent)
    await env.drain(limit=20000)
    env.log.info("%s: %d packets sent, %d copies delivered, %d egress gaps", name,
                 env.scoreboard.sent, env.scoreboard.delivered, env.egress_gaps)


@cocotb.test()
async def test_two_class_rows(dut):
    env = FabricEnv(dut, seed=703, mode=MODE_TWO, credit_delay=CREDIT_DELAY, cycle_limit=100000)
    await env.start()
    for column in range(env.num_ports):
        await set_column(env, column, [None, 1][column % 2], QUANTA)
    await mixed_traffic(env, "two classes", knob("MCQ_CLASS_CYCLES", 3000))
    env.finish()


@cocotb.test()
async def test_mixed_row_modes(dut):
    env = FabricEnv(dut, seed=704, credit_delay=CREDIT_DELAY, cycle_limit=100000)
    await env.start()
    ports = env.num_ports

    # Give each row one of the three modes, with unequal four-class regions
    rows = {mode: [row for row in range(ports) if row % 3 == index]
            for index, mode in enumerate((MODE_ONE, MODE_TWO, MODE_FOUR))}
    await set_row_modes(env, rows[MODE_TWO], MODE_TWO, [48, 80, 0, 0])
    await set_row_modes(env, rows[MODE_FOUR], MODE_FOUR, FOUR_REGIONS)
    env.log.info("row modes: one class %s, two %s, four %s", rows[MODE_ONE], rows[MODE_TWO],
                 rows[MODE_FOUR])
    for column in range(ports):
        await set_column(env, column, [None, 1, 4][column % 3], QUANTA)
    await mixed_traffic(env, "mixed modes", knob("MCQ_CLASS_CYCLES", 3000))
    env.finish()


@cocotb.test()
async def test_credit_loss_two_classes(dut):
    await run_loss(dut, 705, MODE_TWO, "credit loss, two classes")


@cocotb.test()
async def test_credit_loss_four_classes(dut):
    await run_loss(dut, 706, MODE_FOUR, "credit loss, four classes")
