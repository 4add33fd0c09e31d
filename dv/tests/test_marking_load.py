"""Congestion marking under load, at gangs and across COL_MARK commits."""

import os
import re
from collections import Counter, defaultdict

import cocotb

from apb_access import apb_transfer
from drain import commit_command, set_row_modes
from fabric_env import FabricEnv, knob
from gang import LANES, beats_of
from latency import set_column
from marking import drained_holds, encode_col_mark, with_mark
from marking_window import COMMIT_DELAY, MarkingWindow, self_check
from mcq_defs import MAX_BYTES, MIN_BYTES, MODE_FOUR
from mcq_regs import regs
from residence import ResidenceMonitor, check_residence
from test_gang_traffic import endpoints
from traffic import sparse_masks, stream

PORTS = int(os.environ.get("MCQ_NUM_PORTS", "32"))
FULL = knob("MCQ_MARK_FULL", 0)
CREDIT_DELAY = 72
PRESET_SHARE = 0.05

# Thresholds of classes 0 to 3 by column, rotated by class at every fourth column
THRESHOLDS = [[2, 4, 8, 12], [1, 3, 6, 16], [0, 5, 10, 17], [4, 2, 1, 8]]

# Column modes by column, a cut-through threshold or None for store-and-forward
CUT_THROUGH = [1, None, 4, None]

# Settings that the commit test cycles through, as (enable, thresholds)
COMMIT_SETTINGS = [
    (True, [0, 0, 0, 0]),
    (False, [0, 0, 0, 0]),
    (True, [2, 6, 10, 14]),
    (True, [17, 17, 17, 17]),
    (False, [8, 8, 8, 8]),
    (True, [0, 17, 0, 17]),
]

# Core cycles around a commit in which a compare counts as near it
NEAR_BEFORE = 3
NEAR_AFTER = COMMIT_DELAY + 3

# Group ganged at 8 ports, its leader and its rows' own regions
GANGED_GROUP = 1
LEADER_REGIONS = [16, 24, 40, 48]
MEMBER_REGIONS = [48, 40, 24, 16]


def at(*sizes):
    """Register a test at the listed port counts only."""
    def register(function):
        return cocotb.test()(function) if PORTS in sizes else function
    return register


def column_thresholds(column):
    rotation = (column // len(THRESHOLDS)) % 4
    base = THRESHOLDS[column % len(THRESHOLDS)]
    return base[rotation:] + base[:rotation]


async def marking_env(dut, seed, **kwargs):
    """Start the switch with residence stamping on and the mark window following every port."""
    env = FabricEnv(dut, seed=seed, **kwargs)
    await env.start()
    self_check()
    monitor = ResidenceMonitor(env)
    window = MarkingWindow(env)
    await env.commit_stamping(True)
    return env, monitor, window


async def set_marks(env, column, enabled, thresholds):
    """Write COL_MARK of a column and commit the column, failing on a refused access."""
    writes = ((regs.REG_COL_MARK(column), encode_col_mark(thresholds, enabled)),
              (regs.REG_COL_COMMIT, commit_command(column)))
    for address, value in writes:
        _, error, _, _, _ = await apb_transfer(env, address, value)
        if error:
            env.error(f"marking: write of {value:#010x} to {address:#05x} refused with "
                      f"PSLVERR")


def preset(env, packets, share=PRESET_SHARE):
    """Send a share of packets with the mark bit already set, as an earlier stage would."""
    for packet in packets:
        if env.rng.random() < share:
            packet.words[0] = with_mark(packet.words[0])
        yield packet


def uniform_masks(env, multicast):
    """Unicast to every output with a few sparse multicast masks, and the mean copies per packet."""
    ports = env.num_ports
    masks = [1 << port for port in range(ports)] * 10
    masks += sparse_masks(env.rng, ports, multicast, fanout=(2, 3))
    return masks, sum(bin(mask).count("1") for mask in masks) / len(masks)


def close(env, monitor, window, name):
    """Check the residence fields, sum the errors by kind and fail on any error."""
    counts = check_residence(env, monitor)
    if not counts["stamped"]:
        env.error(f"{name}: no copy was delivered with a stamped residence")
    monitor.stop()
    window.stop()
    errors = env.errors + env.scoreboard.errors + env.tracker.errors
    errors += [text for adapter in env.adapters for text in adapter.errors]
    kinds = Counter(re.sub(r"0x[0-9a-f]+|[0-9.]+", "N", text)[:70] for text in errors)
    for kind, count in kinds.most_common(10):
        env.log.info("errors: %d of %s", count, kind)
    env.finish()


def need_both(env, name, counts):
    """Fail if either side of the rule went unchecked."""
    for kind in ("marked", "unmarked"):
        if not counts[kind]:
            env.error(f"{name}: no copy was certainly {kind.replace('un', 'not ')}, so that side "
                      f"of the rule is unchecked")


def log_shares(env, window, name):
    for src, (marked, total) in window.shares().items():
        env.log.info("%s: input %d, %d of %d copies marked (%.1f%%)", name, src, marked, total,
                     100 * marked / total if total else 0.0)


@at(4, 32)
async def test_uniform_marks(dut):
    """Uniform random load at 95% in four classes with a mix of thresholds on every column."""
    window_cycles = knob("MCQ_WINDOW", 20000) if FULL else knob("MCQ_MARK_WINDOW", 3000)
    warmup = knob("MCQ_WARMUP", 2000) if FULL else 1000
    env, monitor, window = await marking_env(dut, 4101, mode=MODE_FOUR,
                                             credit_delay=CREDIT_DELAY,
                                             cycle_limit=warmup + window_cycles + 30000)
    ports = env.num_ports
    for column in range(ports):
        await set_column(env, column, CUT_THROUGH[column % len(CUT_THROUGH)])
        await set_marks(env, column, True, column_thresholds(column))
    masks, copies = uniform_masks(env, max(2, ports // 4))
    load = 0.95 / copies
    start = env.cycle
    stop = start + warmup + window_cycles
    for src in range(ports):
        env.attach(src, preset(env, stream(env, env.rng, src, None, "random", load=load,
                                           masks=masks, start=start, stop=stop, classes=4)))
    env.log.info("uniform: %.3f load per input, %.3f copies per packet, four classes, %d link "
                 "cycles, thresholds by column %s, cut-through thresholds %s (None for "
                 "store-and-forward)", load, copies, stop - start,
                 [column_thresholds(column) for column in range(min(ports, 4))], CUT_THROUGH)
    while env.cycle < stop:
        await env.cycles(1000)
        env.log.info("uniform: link cycle %d of %d", env.cycle - start, stop - start)
    await env.drain(limit=20000)

    window.judge()
    counts = window.summary("uniform")
    need_both(env, "uniform", counts)
    await window.check_congested()
    close(env, monitor, window, "uniform")


@at(8)
async def test_incast_marks(dut):
    """Eight inputs at full load into one output, the marked share reported per input."""
    count = knob("MCQ_MARK_INCAST_PACKETS", 60)
    env, monitor, window = await marking_env(dut, 4102, mode=MODE_FOUR,
                                             credit_delay=CREDIT_DELAY, cycle_limit=60000)
    ports = env.num_ports
    out = ports - 1
    thresholds = [8, 12, 15, 16]
    await set_marks(env, out, True, thresholds)
    start = env.cycle
    for src in range(ports):
        env.attach(src, preset(env, stream(env, env.rng, src, [out], "random", load=1.0,
                                           count=count, start=start, classes=4)))
    env.log.info("incast: %d inputs at full load into output %d, %d packets each, thresholds "
                 "%s", ports, out, count, thresholds)
    await env.drain(limit=40000)

    window.judge()
    counts = window.summary("incast")
    need_both(env, "incast", counts)
    log_shares(env, window, "incast")
    await window.check_congested()
    close(env, monitor, window, "incast")


def near_commits(window):
    """Copies whose compare may lie near a commit of their column, by how they were judged."""
    near = Counter()
    for copy in window.copies:
        earliest, latest = copy.compare
        if latest is None:
            continue
        for cycle, column, _ in window.commits:
            if column != copy.out:
                continue
            if cycle - NEAR_BEFORE <= latest and earliest <= cycle + NEAR_AFTER:
                kind = "hidden" if copy.seen is None else (
                    "uncertain" if len(copy.options) > 1 else "certain")
                near[kind] += 1
    return near


@at(4)
async def test_commit_mid_traffic(dut):
    """COL_MARK enable and thresholds committed under traffic, each compare under its setting."""
    rounds = knob("MCQ_MARK_COMMITS", 16)
    period = knob("MCQ_MARK_COMMIT_PERIOD", 200)
    env, monitor, window = await marking_env(dut, 4103, mode=MODE_FOUR, credit_delay=24,
                                             cycle_limit=period * (rounds + 2) + 30000)
    ports = env.num_ports
    rng = env.rng
    masks, copies = uniform_masks(env, 2)
    load = 0.85 / copies
    start = env.cycle
    stop = start + period * (rounds + 1)
    for src in range(ports):
        env.attach(src, preset(env, stream(env, rng, src, None, "random", load=load, masks=masks,
                                           start=start, stop=stop, classes=4)))
    env.log.info("commit: %d rounds of COL_MARK commits on every column about %d link cycles "
                 "apart, %.3f load per input", rounds, period, load)

    # Commit each column in turn, every column to another setting each round
    for index in range(rounds):
        await env.cycles(rng.randrange(period // 2, period))
        for column in range(ports):
            enabled, thresholds = COMMIT_SETTINGS[(index + column) % len(COMMIT_SETTINGS)]
            await set_marks(env, column, enabled, thresholds)
            await env.cycles(rng.randrange(4, 40))
        env.log.info("commit: round %d done at link cycle %d", index, env.cycle - start)
    await env.drain(limit=20000)

    window.judge()
    counts = window.summary("commit")
    need_both(env, "commit", counts)
    near = near_commits(window)
    env.log.info("commit: %d commits, copies whose compare may lie within %d core cycles before "
                 "and %d after a commit of their column: %d certain, %d uncertain, %d sent "
                 "marked", len(window.commits), NEAR_BEFORE, NEAR_AFTER, near["certain"],
                 near["uncertain"], near["hidden"])
    if not near["certain"]:
        env.error("commit: no certain decision lay near a commit, so the commit window is "
                  "unchecked")
    await window.check_congested()
    close(env, monitor, window, "commit")


def slice_units(env, packet, out):
    """Words that a packet holds in the crosspoint deciding at an output."""
    if packet.src_gang or env.is_ganged(out):
        return beats_of(packet.declared_words)
    return packet.declared_words


def fill_plan(env, rng):
    """Packets that fill every crosspoint and class of the endpoints to a random level.

    Each flow's words fit its region, so every packet is sent while the
    egress is held and nothing is written while the switch reads.
    """
    ends = endpoints(env)
    packets = []
    for src in ends:
        regions = env.adapters[src].region_sizes
        for out in ends:
            for cls in range(len(regions)):
                room = int(rng.random() * regions[cls])
                while True:
                    length = rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)
                    packet = env.new_packet(src, 1 << out, cls, length)
                    packet.src_gang = env.is_ganged(src)
                    units = slice_units(env, packet, out)
                    if units > room:
                        break
                    room -= units
                    packets.append(packet)
    rng.shuffle(packets)
    packets.sort(key=lambda packet: packet.src)
    return packets


def drained_ledger(env, packets):
    """Words held at each copy's read once every packet is written, by (ident, output)."""
    flows = defaultdict(list)
    for packet in packets:
        flows[(packet.src, packet.outputs(env.num_ports)[0], packet.cls)].append(packet)
    held = {}
    for (_, out, _), flow in flows.items():
        flow.sort(key=lambda packet: packet.sent_cycle)
        holds = drained_holds([slice_units(env, packet, out) for packet in flow])
        held.update({(packet.ident, out): words for packet, words in zip(flow, holds)})
    return held


@at(8)
async def test_gang_drained(dut):
    """Input and output gangs beside ports, every crosspoint filled with the egress held."""
    env = FabricEnv(dut, seed=4104, mode=MODE_FOUR, credit_delay=8, cycle_limit=60000)
    await env.start()
    self_check()
    leader = LANES * GANGED_GROUP
    await set_row_modes(env, [leader], MODE_FOUR, LEADER_REGIONS)
    await set_row_modes(env, range(leader + 1, leader + LANES), MODE_FOUR, MEMBER_REGIONS)
    await env.set_gangs(1 << GANGED_GROUP)
    env.set_lane_skew(GANGED_GROUP, "random")
    monitor = ResidenceMonitor(env)
    window = MarkingWindow(env)
    await env.commit_stamping(True)
    ends = endpoints(env)
    env.log.info("gangs: gang %d beside ports %s, lanes skewed at random, leader regions %s, "
                 "member rows %s", leader,
                 [port for port in ends if port != leader], LEADER_REGIONS, MEMBER_REGIONS)

    # Give the members a setting that marks everything, which the gang must ignore
    for column in range(env.num_ports):
        if env.is_member(column):
            await set_marks(env, column, True, [0, 0, 0, 0])
        else:
            await set_marks(env, column, True, column_thresholds(column + 1))

    # Hold every egress, fill the crosspoints, and release once every word is written
    for sink in env.sinks:
        sink.pause = True
    packets = fill_plan(env, env.rng)
    for packet in packets:
        env.offer(packet)
    env.log.info("gangs: %d packets queued with every egress held", len(packets))
    begin = env.cycle
    while any(packet.in_cycle is None for packet in packets):
        if env.cycle - begin > 20000:
            env.error("gangs: the fill was not accepted within 20000 link cycles")
            break
        await env.cycles(16)
    await env.cycles(64)
    release = window.now_cycle()
    for sink in env.sinks:
        sink.pause = False
    env.log.info("gangs: egress released at link cycle %d, core cycle %d", env.cycle, release)
    await env.drain(limit=20000)

    # Hold the copies read after the release to the drained ledger exactly
    window.judge()
    counts = window.summary("gangs")
    need_both(env, "gangs", counts)
    ledger = drained_ledger(env, packets)
    drained = Counter()
    for copy in window.copies:
        if copy.compare[0] <= release:
            drained["early"] += 1
            continue
        drained["drained"] += 1
        words = ledger[(copy.ident, copy.out)]
        if copy.held != (words, words):
            env.error(f"gangs: packet {copy.ident} from input {copy.src} at output {copy.out} "
                      f"read after the release holds {copy.held} words by the port times, "
                      f"{words} by the drained ledger")
        elif copy.seen is not None and len(copy.options) > 1:
            env.error(f"gangs: packet {copy.ident} at output {copy.out} read after the release "
                      f"is uncertain")
        if copy.src == leader or copy.out == leader:
            drained["gang"] += 1
    env.log.info("gangs: %d copies read after the release, %d of them at a gang, %d read "
                 "before it", drained["drained"], drained["gang"], drained["early"])
    if not drained["gang"]:
        env.error("gangs: no gang copy was read after the release")
    log_shares(env, window, "gangs")
    await window.check_congested()
    close(env, monitor, window, "gangs")
