"""Plane check and source stamping at the ports."""

import cocotb

from fabric_env import CORE_PERIOD_PS, LINK_PERIOD_PS, FabricEnv, knob
from gang import LANES
from latency import LatencyMonitor, set_column
from mcq_defs import D, MAX_BYTES, MIN_BYTES
from mcq_regs import regs
from model import (DELIVER, DELIVER_ERRORED, DROP_DISABLED, DROP_PROTOCOL, PLANE_EITHER,
                   SOURCE_LSB, corrupt_header, words_of)
from stats_model import REASON_OFFSET, SETTLE, stat_address
from test_ecc import arm, expect_cause, expect_disarmed, report, wait_for
from test_gang_traffic import describe, endpoints
from traffic import sparse_masks

EVENTS_FILE = "testbench_events.txt"
PLANES = 1 << D["HDR_PLANE_W"]
LANE_W = D["LANE_W"]

# Group ganged beside four ports in builds of 8 ports or more
GANGED_GROUP = 1

# Time bounds of a decision, in ps. A header reaches the check within the
# 30-core-cycle cut-through target of its first word in, and a header word's
# read command comes at most that target plus a full 16-word egress FIFO (and
# a few link cycles of crossing) before its first word out.
COMMIT_WINDOW_PS = 8 * CORE_PERIOD_PS
HEADER_BOUND_PS = 30 * CORE_PERIOD_PS
READ_BOUND_PS = 30 * CORE_PERIOD_PS + 20 * LINK_PERIOD_PS

# Link cycles a commit window stays open in the model before and after the write
WINDOW_LEAD = 48
WINDOW_TAIL = 16

# Bits [127:80] above the CRC that the switch leaves alone, the source field excepted
UPPER_LSB = SOURCE_LSB
UPPER_BITS = ((1 << 48) - 1) << UPPER_LSB


async def plane_env(dut, seed, **kwargs):
    """Start the switch, with group 1 ganged beside four ports where the build has it."""
    env = FabricEnv(dut, seed=seed, **kwargs)
    await env.start()
    if env.num_ports >= 2 * LANES:
        await env.set_gangs(1 << GANGED_GROUP)
    env.log.info("plane: %s", describe(env))
    return env


def fill_upper(env, packet):
    """Send random bits above the CRC, so that stamping must keep every other bit."""
    packet.words[0] = (packet.words[0] & ~UPPER_BITS) | (env.rng.getrandbits(48) << UPPER_LSB)


def masks_of(env, share=0.2):
    """Unicast to every endpoint, and a few multicast masks over the endpoints."""
    ends = endpoints(env)
    picks = sparse_masks(env.rng, len(ends), 4, fanout=(2, len(ends)))
    multicast = [sum(1 << ends[index] for index in range(len(ends)) if (mask >> index) & 1)
                 for mask in picks]
    return [1 << port for port in ends], multicast, share


def pick_mask(env, masks):
    unicast, multicast, share = masks
    return env.rng.choice(multicast if env.rng.random() < share else unicast)


def mixed_stream(env, src, masks, start, stop, load, plane, length=None, wrong=0.0,
                 bad_crc=0.0, upper=0.0, planes=None):
    """Packets of one input: a share of wrong planes and bad CRCs among the good ones."""
    rng = env.rng
    time = float(start)
    while time < stop:
        size = length or rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)
        if planes is not None:
            packet_plane = rng.choice(planes)
        elif rng.random() < wrong:
            packet_plane = rng.choice([other for other in range(PLANES) if other != plane])
        else:
            packet_plane = plane
        crc_ok = rng.random() >= bad_crc
        packet = env.new_packet(src, pick_mask(env, masks), 0, size, arrival=int(time),
                                plane=packet_plane, crc_ok=crc_ok)
        if rng.random() < upper:
            fill_upper(env, packet)
        yield packet
        slots = env.model.input_slots(src, words_of(size))
        time += slots / load


async def read_stat(env, port, name):
    return await env.read_reg(stat_address(port, regs[f"REG_STAT_{name}_OFFSET"]))


def plane_drops(env):
    return sum(1 for packet in env.scoreboard.packets.values()
               if packet.outcome == DROP_PROTOCOL and packet.plane_drop)


def record_events(env):
    """Count the stamped headers and counted plane drops for the coverage report."""
    with open(EVENTS_FILE, "a") as handle:
        handle.write(f"tb_header_stamped {env.scoreboard.stamped}\n")
        handle.write(f"tb_plane_drop_counted {plane_drops(env)}\n")
    env.log.info("plane: %d stamped headers seen, %d plane drops counted",
                 env.scoreboard.stamped, plane_drops(env))


async def check_input_drops(env, port, what):
    """Read the drop counters of one input against the packets the test sent."""
    sent = [packet for packet in env.scoreboard.packets.values() if packet.src == port]
    protocol = sum(1 for packet in sent if packet.outcome == DROP_PROTOCOL)
    plane = sum(1 for packet in sent if packet.outcome == DROP_PROTOCOL and packet.plane_drop)
    counted = {"IN_PROTO": await read_stat(env, port, "IN_PROTO"),
               "IN_PLANE": await read_stat(env, port, "IN_PLANE")}
    env.log.info("%s: input %d sent %d packets, %d dropped under rule 2 of which %d for the "
                 "plane, counters %s", what, port, len(sent), protocol, plane, counted)
    if counted["IN_PROTO"] != protocol or counted["IN_PLANE"] != plane:
        env.error(f"{what}: input {port} counts IN_PROTO {counted['IN_PROTO']} and IN_PLANE "
                  f"{counted['IN_PLANE']}, expected {protocol} and {plane}")
    return protocol, plane


@cocotb.test()
async def test_wrong_plane_under_load(dut):
    env = await plane_env(dut, 4101, credit_delay=8, egress_ready=0.9, cycle_limit=60000)
    plane = 2
    await env.commit_plane(plane, True, True)
    ends = endpoints(env)
    victim = ends[-1]
    masks = masks_of(env)
    length = knob("MCQ_PLANE_CYCLES", 1200)
    start = env.cycle

    # Run every other input at full load while one sends wrong planes and bad CRCs
    for src in ends:
        if src == victim:
            env.attach(src, mixed_stream(env, src, masks, start, start + length, 1.0, plane,
                                         wrong=0.3, bad_crc=0.1))
        else:
            env.attach(src, mixed_stream(env, src, masks, start, start + length, 1.0, plane))
    env.log.info("plane: PLANE_ID %d with the check on, input %d sends wrong planes for %d link "
                 "cycles beside %d inputs at full load", plane, victim, length, len(ends) - 1)
    await env.drain(limit=20000)
    protocol, counted = await check_input_drops(env, victim, "plane")
    crc_only = sum(1 for packet in env.scoreboard.packets.values()
                   if packet.src == victim and not packet.crc_ok and packet.plane != plane)
    if not counted or not crc_only or protocol == counted:
        env.error(f"plane: run too short, {counted} plane drops and {crc_only} wrong planes "
                  f"with a bad CRC")
    for src in ends:
        if src != victim and await read_stat(env, src, "IN_PLANE"):
            env.error(f"plane: input {src} counts a plane drop, it sent none")

    # Turn the check off, after which every plane is delivered
    await env.commit_plane(1, False, False)
    start = env.cycle
    for src in ends:
        env.attach(src, mixed_stream(env, src, masks, start, start + length // 2, 0.8, plane,
                                     planes=list(range(PLANES))))
    env.log.info("plane: check off, every input sends all four planes")
    await env.drain(limit=20000)
    delivered = {packet.plane for packet in env.scoreboard.packets.values()
                 if packet.sent_cycle >= start and packet.delivered}
    if delivered != set(range(PLANES)):
        env.error(f"plane: with the check off only planes {sorted(delivered)} were delivered")
    await check_input_drops(env, victim, "check off")
    record_events(env)
    env.finish()


@cocotb.test()
async def test_source_stamping(dut):
    env = await plane_env(dut, 4102, credit_delay=8, egress_ready=0.8, cycle_limit=60000)
    ends = endpoints(env)
    masks = masks_of(env, share=0.3)
    length = knob("MCQ_PLANE_CYCLES", 1200)

    # Stamp with the check on, then off, then stop stamping
    for plane_id, check, stamp in ((3, True, True), (0, False, True), (3, True, False)):
        await env.commit_plane(plane_id, check, stamp)
        start = env.cycle
        seen = env.scoreboard.stamped
        for src in ends:
            env.attach(src, mixed_stream(env, src, masks, start, start + length // 2, 0.9,
                                         plane_id, upper=0.5))
        await env.drain(limit=20000)
        copies = [(packet, port) for packet in env.scoreboard.packets.values()
                  if packet.sent_cycle >= start for port in packet.delivered]
        sources = {packet.src for packet, port in copies
                   if packet.stamped_seen.get(port) is not None}
        env.log.info("stamping: %s, %d copies delivered, %d stamped, %d sources told apart",
                     "on" if stamp else "off", len(copies), env.scoreboard.stamped - seen,
                     len(sources))
        if stamp and env.scoreboard.stamped - seen < len(copies) // 2:
            env.error(f"stamping: {env.scoreboard.stamped - seen} stamped headers of "
                      f"{len(copies)} copies")
        if not stamp and env.scoreboard.stamped != seen:
            env.error("stamping: headers stamped while stamping is off")
        if len(sources) < len(ends) - 1:
            env.error(f"stamping: headers of only {sorted(sources)} told stamped from sent")
    record_events(env)
    env.finish()


def settings_between(timeline, low, high):
    """Settings a decision made between low and high (ps) may have used.

    A commit may apply from the start of its write to COMMIT_WINDOW_PS after its end.
    """
    current = timeline[0][2]
    allowed = set()
    for start, end, new in timeline[1:]:
        if end + COMMIT_WINDOW_PS < low:
            current = new
            continue
        if high < start:
            break
        allowed.update((current, new))
        current = new
    allowed.add(current)
    return allowed


async def open_commit(env, old, new):
    """Commit a new setting with a window in the model around the write."""
    model = env.model
    model.plane_window = new[:2]
    model.stamp_window = new[2]
    if old[2] != new[2]:
        # Copies still inside may be read on either side of the commit
        for packet in env.scoreboard.packets.values():
            for port in packet.outputs(env.num_ports):
                if port not in packet.delivered:
                    packet.stamp[port] = None
    await env.cycles(WINDOW_LEAD)
    start, end = await env.commit_plane(*new)
    model.plane_window = old[:2]
    model.stamp_window = old[2]
    await env.cycles(WINDOW_TAIL)
    model.plane_window = None
    model.stamp_window = None
    return start, end


def resolve(env):
    """Settle every packet the model left open: delivered at every output, or dropped."""
    resolved = {"delivered": 0, "dropped": 0}
    for packet in env.scoreboard.packets.values():
        if packet.outcome != PLANE_EITHER:
            continue
        outputs = set(packet.outputs(env.num_ports))
        if set(packet.delivered) == outputs:
            packet.outcome = DELIVER
            resolved["delivered"] += 1
        elif not packet.delivered:
            packet.outcome = DROP_PROTOCOL
            packet.plane_drop = packet.crc_ok
            env.sender(packet.src).release(packet)
            resolved["dropped"] += 1
        else:
            env.error(f"packet {packet.ident} from input {packet.src} delivered at "
                      f"{sorted(packet.delivered)} of {sorted(outputs)}, judged both ways")
    return resolved


def check_decisions(env, monitor, timeline):
    """Hold every packet and copy to the settings its decision times allow."""
    stamps = [(start, end, setting[2]) for start, end, setting in timeline]
    planes = [(start, end, setting[:2]) for start, end, setting in timeline]
    counts = {"either plane": 0, "either stamp": 0, "checked copies": 0}
    for packet in env.scoreboard.packets.values():
        first_in = monitor.first_in.get(packet.ident)
        if first_in is None:
            env.error(f"packet {packet.ident}: first word never seen at input {packet.src}")
            continue
        allowed = settings_between(planes, first_in, first_in + HEADER_BOUND_PS)
        verdicts = {env.model.wrong_plane(packet, *setting) for setting in allowed}
        dropped = not packet.delivered
        if len(verdicts) > 1:
            counts["either plane"] += 1
        if dropped not in verdicts:
            env.error(f"packet {packet.ident} plane {packet.plane} from input {packet.src} "
                      f"{'dropped' if dropped else 'delivered'}, settings {sorted(allowed)} "
                      f"allow only {'a drop' if True in verdicts else 'delivery'}")
        for port in packet.delivered:
            first_out = monitor.first_out.get((packet.ident, port))
            seen = packet.stamped_seen.get(port)
            if first_out is None or seen is None:
                continue
            counts["checked copies"] += 1
            allowed = settings_between(stamps, max(first_in, first_out - READ_BOUND_PS),
                                       first_out)
            if len(allowed) > 1:
                counts["either stamp"] += 1
            if seen not in allowed:
                env.error(f"packet {packet.ident} from input {packet.src} at output {port} "
                          f"{'stamped' if seen else 'not stamped'}, its read allows only "
                          f"{sorted(allowed)}")
    return counts


@cocotb.test()
async def test_commit_mid_traffic(dut):
    env = await plane_env(dut, 4103, credit_delay=8, egress_ready=0.9, cycle_limit=80000)
    monitor = LatencyMonitor(env)
    rng = env.rng
    ends = endpoints(env)
    masks = masks_of(env, share=0.25)
    settings = [(1, True, True), (2, True, False), (2, False, True), (1, True, False),
                (3, True, True), (1, True, True), (1, False, False), (2, True, True)]
    commits = knob("MCQ_PLANE_COMMITS", len(settings) - 1)

    # Give each input one length, so that a dropped charge can be returned exactly
    lengths = {src: rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4) for src in ends}
    await env.commit_plane(*settings[0])
    timeline = [(0, 0, settings[0])]
    period = knob("MCQ_PLANE_COMMIT_PERIOD", 300)
    start = env.cycle
    stop = start + period * (commits + 1)
    for src in ends:
        env.attach(src, mixed_stream(env, src, masks, start, stop, 0.85, 1, length=lengths[src],
                                     planes=[1, 2, 3]))
    env.log.info("plane commit: %d commits %d link cycles apart, lengths %s", commits, period,
                 lengths)

    # Commit each setting at a random point of the traffic
    for index in range(1, commits + 1):
        await env.cycles(rng.randrange(period // 2, period))
        old, new = timeline[-1][2], settings[index % len(settings)]
        begin, end = await open_commit(env, old, new)
        timeline.append((begin, end, new))
        env.log.info("plane commit: %s to %s, write from %.0f to %.0f ns", old, new,
                     begin / 1000, end / 1000)

    # Wait for the switch to empty, then settle the packets sent inside a window
    limit = env.cycle + 20000
    while not env.quiet() and env.cycle < limit:
        await env.cycles(16)
    await env.cycles(400)
    resolved = resolve(env)
    counts = check_decisions(env, monitor, timeline)
    env.log.info("plane commit: packets inside a window %s, decisions %s", resolved, counts)
    if not counts["either plane"] or not counts["checked copies"]:
        env.error("plane commit: no header met a commit window, the test checks nothing there")
    await env.drain(limit=20000)
    for src in ends:
        await check_input_drops(env, src, "plane commit")
    monitor.stop()
    record_events(env)
    env.finish()


def flips(rng):
    """One to three header bits under the CRC or in it, often in the plane field."""
    count = rng.randint(1, 3)
    bits = set()
    if rng.random() < 0.3:
        bits.add(D["HDR_PLANE_LSB"] + rng.randrange(D["HDR_PLANE_W"]))
    while len(bits) < count:
        bits.add(rng.randrange(D["HDR_CRC_LSB"] + D["HDR_CRC_W"]))
    return sorted(bits)


@cocotb.test()
async def test_header_bit_errors(dut):
    env = await plane_env(dut, 4104, credit_delay=8, cycle_limit=60000)
    plane = 1
    await env.commit_plane(plane, True, True)
    ends = endpoints(env)
    src, dst = ends[1], ends[0]
    count = knob("MCQ_PLANE_PACKETS", 150)
    masks = masks_of(env)
    start = env.cycle

    # Load the other inputs, and corrupt a third of one flow after its CRC
    for other in ends:
        if other != src:
            env.attach(other, mixed_stream(env, other, masks, start, start + 4 * count, 0.7,
                                           plane))
    corrupted = 0
    time = start
    for _ in range(count):
        length = env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)
        packet = env.new_packet(src, 1 << dst, 0, length, arrival=time, plane=plane)
        if env.rng.random() < 0.33:
            corrupt_header(packet, flips(env.rng))
            corrupted += 1
        env.offer(packet)
        time += words_of(length)
    env.log.info("header errors: %d of %d packets from input %d to output %d corrupted after "
                 "the CRC", corrupted, count, src, dst)
    await env.drain(limit=20000)
    protocol, counted = await check_input_drops(env, src, "header errors")
    if protocol != corrupted or counted:
        env.error(f"header errors: {protocol} rule 2 drops and {counted} plane drops for "
                  f"{corrupted} corrupted headers")
    record_events(env)
    env.finish()


@cocotb.test()
async def test_ecc_header_word(dut):
    env = await plane_env(dut, 4105, credit_delay=8, cycle_limit=30000)
    await env.commit_plane(0, True, True)
    ports = range(1, LANES)

    # Lane 2 holds the testbench identity, so lanes 0, 1 and 3 take the errors
    cases = [("single", 0, False), ("single", 1, False), ("single", 3, False),
             ("double", 1, True), ("double", 0, True), ("side", None, True)]
    for name, lane, uncorrectable in cases:
        row, column = env.rng.choice(ports), env.rng.choice(range(LANES))
        target = regs.INJECT_TARGET_SIDE if lane is None else regs.INJECT_TARGET_DATA
        await arm(env, row, column, target, lane or 0, double=name == "double")
        packet = env.new_packet(row, 1 << column, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1,
                                                                       4))
        if uncorrectable:
            stored = list(packet.words[:packet.declared_words])
            if name == "double":
                stored[0] ^= 3 << (LANE_W * lane)
            packet.altered[column] = (stored, True)
        env.offer(packet)
        await wait_for(env, lambda: column in packet.delivered, 2000,
                       f"packet {packet.ident} at output {column}")
        stamped = packet.stamped_seen.get(column)
        env.log.info("ECC header: %s error in lane %s of crosspoint (%d, %d), header %s, "
                     "poisoned %s", name, lane, row, column,
                     "stamped" if stamped else "not stamped", column in packet.poisoned)
        if not stamped:
            env.error(f"ECC header: {name} error in lane {lane}: header not stamped")
        report(env, packet, column, "data_uncorr" if uncorrectable else "data_corr")
        await expect_disarmed(env, f"{name} lane {lane}")
        await expect_cause(env, regs.INT_DATA_UNCORR if uncorrectable else regs.INT_CORRECTED,
                           "DATA_UNCORR" if uncorrectable else "CORRECTED")
    await env.drain(limit=4000)
    record_events(env)
    env.finish()


async def loss_balance(env, what):
    """Balance every output copy and every unwritten drop against the counters."""
    ports = env.num_ports
    packets = list(env.scoreboard.packets.values())
    failures = 0
    for port in endpoints(env):
        passed = [packet for packet in packets if (packet.mask >> port) & 1
                  and packet.outcome not in (DROP_PROTOCOL, DROP_DISABLED)]
        good = sum(1 for packet in passed
                   if port in packet.delivered and port not in packet.poisoned)
        errored = sum(1 for packet in passed if port in packet.poisoned)
        sent = 0
        for cls in range(D["CLASSES"]):
            sent += await env.read_reg(regs.REG_STAT_CLASS(port, cls,
                                                           regs.REG_STAT_OUT_PKTS_OFFSET))
        poisoned = await read_stat(env, port, "OUT_POISONED")
        discarded = {reason: await env.read_reg(stat_address(port, offset))
                     for reason, offset in REASON_OFFSET.items()}
        env.log.info("%s: output %d, %d copies passed the checks: %d good, %d errored, "
                     "counters OUT_PKTS %d, OUT_POISONED %d, discards %s", what, port,
                     len(passed), good, errored, sent, poisoned, discarded)
        if sent - poisoned != good or poisoned != errored:
            failures += 1
            env.error(f"{what}: output {port} delivered {good} good and {errored} errored, "
                      f"counters give {sent - poisoned} and {poisoned}")
        if sent + sum(discarded.values()) != len(passed):
            failures += 1
            env.error(f"{what}: output {port} accounts for {sent + sum(discarded.values())} "
                      f"copies, {len(passed)} passed the checks")
    for port in endpoints(env):
        unwritten = [packet for packet in packets if packet.src == port
                     and packet.outcome in (DROP_PROTOCOL, DROP_DISABLED)]
        counted = (await read_stat(env, port, "IN_PROTO")
                   + await read_stat(env, port, "IN_DISABLED"))
        if counted != len(unwritten):
            failures += 1
            env.error(f"{what}: input {port} dropped {len(unwritten)} packets unwritten, "
                      f"IN_PROTO and IN_DISABLED count {counted}")
    env.log.info("%s: losses balanced at %d outputs and inputs, %d failures", what, ports,
                 failures)


@cocotb.test()
async def test_loss_balance(dut):
    env = await plane_env(dut, 4106, credit_delay=8, egress_ready=0.9, cycle_limit=60000)
    plane = 3
    await env.commit_plane(plane, True, True)
    ends = endpoints(env)
    masks = masks_of(env)
    length = knob("MCQ_PLANE_CYCLES", 1200)
    disabled = ends[1]
    cut_column = ends[2]

    # Disable one input and cut through on one column
    await env.write_enables(env.model.in_enable & ~(1 << disabled), env.model.out_enable)
    await set_column(env, cut_column, 1)

    # Load every input with wrong planes, bad CRCs, marked and errored packets among good ones
    start = env.cycle
    for src in ends:
        env.attach(src, mixed_stream(env, src, masks, start, start + length, 0.8, plane,
                                     wrong=0.1, bad_crc=0.05))
    plain = [port for port in ends if not env.is_ganged(port) and port != disabled]
    for index in range(length // 50):
        src = env.rng.choice(plain)
        destinations = [port for port in ends if port != cut_column]
        mask = 1 << env.rng.choice(destinations)
        if index % 2:
            packet = env.new_packet(src, mask, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES, 4) + 2,
                                    arrival=start + 50 * index, plane=plane)
        else:
            size = env.rng.randrange(2 * 32, MAX_BYTES + 1, 4)
            packet = env.new_packet(src, mask, 0, size, arrival=start + 50 * index, plane=plane,
                                    tuser_word=words_of(size) - 1)
        env.offer(packet)
    env.log.info("loss balance: input %d disabled, column %d cut through, marked and errored "
                 "packets to the other columns", disabled, cut_column)
    await env.drain(limit=20000)

    # Deliver errored copies through the cut-through column and one uncorrectable word
    await env.write_enables(env.model.in_enable | 1 << disabled, env.model.out_enable)
    src = plain[0]
    for _ in range(3):
        packet = env.new_packet(src, 1 << cut_column, 0, MAX_BYTES, plane=plane,
                                tuser_word=words_of(MAX_BYTES) - 1)
        if env.model.outcome_at(packet, cut_column) != DELIVER_ERRORED:
            env.error("loss balance: model does not deliver a cut-through error errored")
        env.offer(packet)
        await env.drain(limit=3000, statistics=False)
    row, column = plain[-1], ends[0]
    await arm(env, row, column, regs.INJECT_TARGET_DATA, 3, double=True)
    packet = env.new_packet(row, 1 << column, 0, MAX_BYTES, plane=plane)
    stored = list(packet.words[:packet.declared_words])
    stored[0] ^= 3 << (LANE_W * 3)
    packet.altered[column] = (stored, True)
    env.offer(packet)
    await wait_for(env, lambda: column in packet.delivered, 2000,
                   f"packet {packet.ident} at output {column}")
    report(env, packet, column, "data_uncorr")
    await env.drain(limit=4000)
    await env.cycles(SETTLE)
    await loss_balance(env, "loss balance")
    outcomes = {}
    for packet in env.scoreboard.packets.values():
        outcomes[packet.outcome] = outcomes.get(packet.outcome, 0) + 1
    env.log.info("loss balance: outcomes %s", outcomes)
    for wanted in (DROP_PROTOCOL, DROP_DISABLED, "marked", "error", DELIVER):
        if not outcomes.get(wanted):
            env.error(f"loss balance: no packet with outcome {wanted}, the run is too short")
    record_events(env)
    env.finish()
