"""Residence stamping in the fabric header and the saturating MAX_RES."""

import os
import re
from collections import Counter

import cocotb

from fabric_env import FabricEnv, knob
from gang import LANES
from latency import set_column, set_columns
from mcq_defs import MAX_BYTES, MIN_BYTES, MODE_FOUR
from model import RES_SATURATED, residence_of, with_residence
from residence import ResidenceMonitor, check_residence, read_max_res, record_events
from test_gang_traffic import ONE_GANG, TWO_GANGS, describe, endpoints, logical_mask
from test_latency import CUT_THROUGH_LIMIT
from test_plane_check import fill_upper
from traffic import sparse_masks, stream

PORTS = int(os.environ.get("MCQ_NUM_PORTS", "32"))
FULL = knob("MCQ_RES_FULL", 0)
CREDIT_DELAY = 72

# Link cycles of an egress hold whose early packets wait more than 65,536 core
# cycles (58,000 link cycles are 66,816 core cycles)
HOLD_CYCLES = knob("MCQ_RES_HOLD_CYCLES", 58000)

# Packets sent this many link cycles before the end of the hold wait well under
# and just under 65,536 core cycles
LATE_SENDS = (8000, 52000)

# Uniform load runs at 32 ports under make measure only
UNIFORM_SIZES = (4, 32) if FULL else (4,)


def at(*sizes):
    """Register a test at the listed port counts only."""
    def register(function):
        return cocotb.test()(function) if PORTS in sizes else function
    return register


async def residence_env(dut, seed, **kwargs):
    """Start the switch with residence stamping on and every copy timed at the ports."""
    env = FabricEnv(dut, seed=seed, **kwargs)
    await env.start()
    monitor = ResidenceMonitor(env)
    await env.commit_stamping(True)
    return env, monitor


def scramble(env, packet, share):
    """Send a share of packets with random residence bits, which only a stamp may change."""
    if env.rng.random() < share:
        packet.words[0] = with_residence(packet.words[0], env.rng.getrandbits(16))
    return packet


def scrambled(env, packets, share):
    for packet in packets:
        yield scramble(env, packet, share)


def close(env, monitor, counts=None, commits=0):
    """Check every copy, record the cover events and fail on any error."""
    if counts is None:
        counts = check_residence(env, monitor)
    if not counts["stamped"]:
        env.error("residence: no copy was delivered with a stamped residence")
    record_events(counts, commits)
    monitor.stop()

    # Sum the errors by kind, because the log shows only the first few
    errors = env.errors + env.scoreboard.errors + env.tracker.errors
    errors += [text for adapter in env.adapters for text in adapter.errors]
    kinds = Counter(re.sub(r"0x[0-9a-f]+|[0-9.]+", "N", text)[:70] for text in errors)
    for kind, count in kinds.most_common(10):
        env.log.info("errors: %d of %s", count, kind)
    env.finish()
    return counts


async def wait_delivered(env, packet, out, limit=400):
    start = env.cycle
    while out not in packet.delivered:
        if env.cycle - start > limit:
            env.error(f"input {packet.src} to output {out}: not delivered within {limit} link "
                      f"cycles")
            return False
        await env.cycles(1)
    return True


@at(32)
async def test_unloaded_pairs(dut):
    """Every input to every output with no other packet in its row or column.

    Each round sends one packet on every input to a permutation of the
    outputs. With MCQ_RES_PAIRS_ALONE set, each packet is sent alone instead,
    which takes about 30 times as long at 32 ports.
    """
    rounds = knob("MCQ_RES_PAIR_ROUNDS", 1)
    alone = knob("MCQ_RES_PAIRS_ALONE", 0)
    ports = PORTS
    per_round = ports * ports * 40 if alone else ports * 80
    env, monitor = await residence_env(dut, 3601, credit_delay=8,
                                       cycle_limit=20000 + per_round * rounds)
    settings = [("threshold 1", 1), ("store-and-forward", None)]
    worst = 0.0
    for index in range(rounds):
        name, threshold = settings[index % len(settings)]
        await set_columns(env, threshold)
        env.log.info("pairs: %s, %d pairs, %s", name, ports * ports,
                     "one packet at a time" if alone else "one permutation at a time")
        for shift in range(ports):
            pairs = [(src, (src + shift) % ports) for src in range(ports)]
            for batch in ([[pair] for pair in pairs] if alone else [pairs]):
                sent = []
                for src, out in batch:
                    length = MIN_BYTES * (1 + (src + out + index) % 10)
                    packet = env.new_packet(src, 1 << out, 0, length)
                    env.offer(packet)
                    sent.append((packet, out))
                for packet, out in sent:
                    if not await wait_delivered(env, packet, out):
                        continue
                    delay = monitor.port_to_port(packet, out)
                    if threshold == 1:
                        worst = max(worst, delay)
                    if threshold == 1 and delay > CUT_THROUGH_LIMIT:
                        env.error(f"pairs: input {packet.src} to output {out} took {delay:.1f} "
                                  f"core cycles with residence stamping on, target "
                                  f"{CUT_THROUGH_LIMIT}")

                # Read the residence of single copies, which MAX_RES gives exactly
                if alone or shift % 8 == 0:
                    for packet, out in sent:
                        await read_max_res(env, out)
            if shift % 8 == 7:
                env.log.info("pairs: %s, %d of %d permutations done at link cycle %d", name,
                             shift + 1, ports, env.cycle)
        await env.drain(limit=4000)
    env.log.info("pairs: worst cut-through first word in to first word out %.1f core cycles "
                 "(target %d)", worst, CUT_THROUGH_LIMIT)
    close(env, monitor)


@at(*UNIFORM_SIZES)
async def test_uniform_load(dut):
    """Uniform random unicast at 95% load in four classes, every copy stamped."""
    window = knob("MCQ_WINDOW", 20000)
    warmup = knob("MCQ_WARMUP", 2000)
    env, monitor = await residence_env(dut, 3602, mode=MODE_FOUR, credit_delay=CREDIT_DELAY,
                                       cycle_limit=warmup + window + 30000)
    start = env.cycle
    stop = start + warmup + window
    everyone = list(range(env.num_ports))
    for src in everyone:
        env.attach(src, scrambled(env, stream(env, env.rng, src, everyone, "random", load=0.95,
                                              start=start, stop=stop, classes=4), 0.3))
    env.log.info("uniform: 95%% load, four classes, %d link cycles", stop - start)
    while env.cycle < stop:
        await env.cycles(1000)
        env.log.info("uniform: link cycle %d of %d, %d copies timed", env.cycle - start,
                     stop - start, monitor.timed)
    await env.drain(limit=20000)
    close(env, monitor)


def queue_to(env, out, senders, count):
    """Queue `count` packets of random length from each sender to one output."""
    packets = []
    for src in senders:
        for _ in range(count):
            length = env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)
            packet = scramble(env, env.new_packet(src, 1 << out, 0, length), 0.5)
            env.offer(packet)
            packets.append(packet)
    return packets


async def accepted(env, packets, limit=2000):
    """Wait until every packet has passed its ingress port, and a little longer."""
    start = env.cycle
    while any(packet.in_cycle is None for packet in packets):
        if env.cycle - start > limit:
            env.error(f"{len(packets)} queued packets not accepted within {limit} link cycles")
            break
        await env.cycles(8)
    await env.cycles(32)


def held_copies(env, out, late=()):
    """Count the copies at a held output that read 0xFFFF, and log the late ones."""
    values = [packet.residence_seen[out] for packet in env.scoreboard.packets.values()
              if out in packet.residence_seen]
    saturated = sum(1 for value in values if value == RES_SATURATED)
    env.log.info("hold: %d copies at output %d, %d read 0xFFFF", len(values), out, saturated)
    for packet in late:
        env.log.info("hold: late packet %d reads %#06x", packet.ident,
                     packet.residence_seen.get(out, 0))
    return saturated


@at(4)
async def test_held_egress(dut):
    """Two egress ports held past 65,536 core cycles, one queue stamped and one not.

    The early packets of each queue fill the egress FIFO and wait out the hold
    there, and the later ones wait in their crosspoints and must read 0xFFFF
    if stamped, with MAX_RES of both outputs saturated. Two packets sent late
    in the hold wait well under and just under 65,536 core cycles.
    """
    env, monitor = await residence_env(dut, 3603, credit_delay=8,
                                       cycle_limit=HOLD_CYCLES + 40000)
    stamped, plain = 0, 1
    everyone = list(range(env.num_ports))
    for out in (stamped, plain):
        env.sinks[out].pause = True
    start = env.cycle
    release = start + HOLD_CYCLES
    env.log.info("hold: outputs %d and %d held for %d link cycles from link cycle %d", stamped,
                 plain, HOLD_CYCLES, start)

    # Queue the stamped packets, then the unstamped ones, each set past its header check
    await accepted(env, queue_to(env, stamped, everyone, 6))
    await env.commit_stamping(False)
    await accepted(env, queue_to(env, plain, everyone, 3))
    await env.commit_stamping(True)

    # Run the other outputs for a while, and send the late packets
    others = [port for port in everyone if port not in (stamped, plain)]
    now = env.cycle
    for src in everyone:
        env.attach(src, scrambled(env, stream(env, env.rng, src, others, "random", load=0.3,
                                              start=now, stop=now + 2000), 0.3))
    late = []
    for before in sorted(LATE_SENDS, reverse=True):
        while env.cycle < release - before:
            await env.cycles(min(5000, release - before - env.cycle))
        packet = env.new_packet(everyone[-1], 1 << stamped, 0, MIN_BYTES)
        env.offer(packet)
        late.append(packet)
        env.log.info("hold: packet %d sent %d link cycles before the release", packet.ident,
                     before)
    while env.cycle < release:
        await env.cycles(min(5000, release - env.cycle))
        env.log.info("hold: link cycle %d of %d", env.cycle - start, HOLD_CYCLES)
    for out in (stamped, plain):
        env.sinks[out].pause = False
    await env.drain(limit=20000, statistics=False)
    if not held_copies(env, stamped, late):
        env.error(f"hold: no copy at output {stamped} read 0xFFFF after the hold")
    held_copies(env, plain)

    # Read the saturated maxima, then the cleared ones
    for out in (stamped, plain):
        if await read_max_res(env, out) != RES_SATURATED:
            env.error(f"hold: MAX_RES of output {out} is not saturated after the hold")
        if await read_max_res(env, out):
            env.error(f"hold: MAX_RES of output {out} not cleared by its read")
    await env.check_statistics()
    close(env, monitor)


@at(4)
async def test_column_modes(dut):
    """Cut-through and store-and-forward columns side by side under load and backpressure."""
    length = knob("MCQ_RES_CYCLES", 3000)
    env, monitor = await residence_env(dut, 3604, credit_delay=24, egress_ready=0.8,
                                       cycle_limit=length + 30000)
    ports = env.num_ports
    thresholds = [1, 4, None, None]
    for column in range(ports):
        await set_column(env, column, thresholds[column % len(thresholds)])
    masks = [1 << port for port in range(ports)] * 3 + sparse_masks(env.rng, ports, 4)
    start = env.cycle
    for src in range(ports):
        env.attach(src, scrambled(env, stream(env, env.rng, src, None, "random", load=0.8,
                                              masks=masks, start=start, stop=start + length),
                                       0.3))
    env.log.info("modes: columns at thresholds %s (None for store-and-forward), %d link "
                 "cycles at 80%% load, egress ready 80%%", thresholds, length)
    await env.drain(limit=20000)
    close(env, monitor)


@at(4)
async def test_commit_mid_traffic(dut):
    """Residence stamping turned on and off under traffic, each packet stamped or left as sent."""
    commits = knob("MCQ_RES_COMMITS", 8)
    period = knob("MCQ_RES_COMMIT_PERIOD", 250)
    env, monitor = await residence_env(dut, 3605, credit_delay=8, egress_ready=0.9,
                                       cycle_limit=period * (commits + 2) + 30000)
    ports = env.num_ports
    rng = env.rng
    model = env.model
    timeline = [(0, 0, True)]
    masks = [1 << port for port in range(ports)] * 2 + sparse_masks(rng, ports, 4)
    start = env.cycle
    stop = start + period * (commits + 1)
    for src in range(ports):
        env.attach(src, scrambled(env, stream(env, rng, src, None, "random", load=0.85,
                                              masks=masks, start=start, stop=stop), 1.0))
    env.log.info("commit: %d commits about %d link cycles apart, every header sent with "
                 "random residence bits", commits, period)

    # Leave the scoreboard free on every copy still inside while a commit is open
    for index in range(commits):
        await env.cycles(rng.randrange(period // 2, period))
        new = index % 2 == 1
        model.residence_window = new
        for packet in env.scoreboard.packets.values():
            if not packet.delivered:
                packet.residence = None
        await env.cycles(48)
        begin, end = await env.commit_stamping(new)
        model.residence_window = not new
        await env.cycles(16)
        model.residence_window = None
        timeline.append((begin, end, new))
    await env.drain(limit=20000)
    counts = check_residence(env, monitor, timeline)
    if not counts["either"]:
        env.error("commit: no header met a commit window, the test checks nothing there")
    plain = sum(1 for packet in env.scoreboard.packets.values()
                for port, value in packet.residence_seen.items()
                if value == residence_of(packet.words[0]))
    env.log.info("commit: %d copies left as sent", plain)
    if not plain:
        env.error("commit: no copy was left as sent while stamping was off")
    close(env, monitor, counts, commits if counts["either"] else 0)


@at(4)
async def test_max_res(dut):
    """MAX_RES of every output against the model, with stamping on and off in turn."""
    rounds = knob("MCQ_RES_ROUNDS", 4)
    env, monitor = await residence_env(dut, 3606, credit_delay=24, egress_ready=0.7,
                                       cycle_limit=rounds * 3000 + 30000)
    ports = env.num_ports
    everyone = list(range(ports))

    # Read every output after each burst, the stamp on in one round and off in the next
    for index in range(rounds):
        stamping = index % 2 == 0
        if stamping != env.model.stamp_residence:
            await env.commit_stamping(stamping)
        start = env.cycle
        for src in everyone:
            env.attach(src, scrambled(env, stream(env, env.rng, src, everyone, "random",
                                                  load=0.7, start=start, stop=start + 800), 0.3))
        await env.drain(limit=10000, statistics=False)
        env.log.info("max res: round %d, stamping %s", index, "on" if stamping else "off")
        for port in everyone:
            await read_max_res(env, port)

    await env.check_statistics()
    close(env, monitor)


@at(4)
async def test_source_and_residence(dut):
    """Source and residence stamping together, with random bits sent above the CRC."""
    length = knob("MCQ_RES_CYCLES", 3000)
    env, monitor = await residence_env(dut, 3607, credit_delay=8, egress_ready=0.85,
                                       cycle_limit=length + 30000)
    env.plane = 2
    await env.commit_plane(2, True, True)
    ports = env.num_ports
    masks = [1 << port for port in range(ports)] * 2 + sparse_masks(env.rng, ports, 4)
    await set_columns(env, 1)
    start = env.cycle

    def upper(packets):
        for packet in packets:
            if env.rng.random() < 0.5:
                fill_upper(env, packet)
            yield packet

    for src in range(ports):
        env.attach(src, upper(stream(env, env.rng, src, None, "random", load=0.8, masks=masks,
                                     start=start, stop=start + length, plane=2)))
    env.log.info("source and residence: plane 2 checked, both stamps on, %d link cycles",
                 length)
    await env.drain(limit=20000)
    copies = env.scoreboard.delivered
    if env.scoreboard.stamped != copies:
        env.error(f"source and residence: {env.scoreboard.stamped} source stamps in {copies} "
                  f"copies")
    close(env, monitor)


@at(8)
async def test_gangs(dut):
    """Input and output gangs with lanes skewed, alone and under load, in both column modes."""
    length = knob("MCQ_RES_GANG_CYCLES", 1500)
    env, monitor = await residence_env(dut, 3608, credit_delay=8,
                                       cycle_limit=8 * length + 40000)

    # Commit the column modes before ganging. Gang 0 then stores and forwards and
    # gang 1 cuts through, as their leader columns do, and of the ports of group 1
    # two cut through and two store and forward.
    thresholds = [None, None, None, None, 1, 1, None, None]
    for column in range(env.num_ports):
        await set_column(env, column, thresholds[column % len(thresholds)])
    for groups in (ONE_GANG, TWO_GANGS):
        await env.set_gangs(groups)
        for leader in endpoints(env):
            if env.is_ganged(leader):
                env.set_lane_skew(leader // LANES, "random")
        ends = endpoints(env)
        env.log.info("gangs: %s, lanes skewed at random by up to 4 link cycles", describe(env))

        # Time every pair alone, and read its residence from MAX_RES as well
        for src in ends:
            for out in ends:
                packet = env.new_packet(src, 1 << out, 0,
                                        env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4))
                env.offer(packet)
                if await wait_delivered(env, packet, out):
                    await read_max_res(env, out)
        await env.drain(limit=4000)

        # Load every endpoint with unicast and multicast, egress held off at random
        masks = [1 << port for port in ends] * 2 + [
            logical_mask(env, mask)
            for mask in sparse_masks(env.rng, len(ends), 4, fanout=(2, len(ends)))]
        env.egress_ready = 0.8
        backpressure = cocotb.start_soon(env._backpressure())
        start = env.cycle
        for src in ends:
            env.attach(src, scrambled(env, stream(env, env.rng, src, None, "random", load=0.5,
                                                  masks=masks, start=start,
                                                  stop=start + length), 0.3))
        await env.drain(limit=20000)
        backpressure.cancel()
        env.egress_ready = 1.0
        for sink in env.sinks:
            sink.pause = False
    close(env, monitor)
