"""Directed gang cases at 8 ports."""

from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge, Timer

from apb_access import APB_LIMIT, apb_transfer
from contain import ENABLE_RACE, everyone
from drain import drain_row
from fabric_env import CORE_PERIOD_PS, LINK_PERIOD_PS, FabricEnv, WatchdogError, knob
from gang import (LANES, REG_GANG, REG_GANG_STATUS, STATUS_ACTIVE_MASK, STATUS_PENDING_SHIFT,
                  beats_of)
from latency import set_column
from mcq_defs import MAX_BYTES, MIN_BYTES
from mcq_regs import regs
from model import DROP_DISABLED, DROP_ERROR
from test_ecc import arm, expect_disarmed
import test_gang_commit as commit_tests
from test_gang_contain import Check
from test_gang_lanes import (cut_inputs, cut_port_outputs, lane_gap, link_reset, long_lane,
                             short_lane, wait_ports_quiet)
from test_gang_traffic import (ONE_GANG, describe, endpoints, gang_leaders, ganged_env,
                               plain_ports)
from traffic import flush_queues, stream, wait_accepted

GROUP = 1
GLOBAL_PENDING_GANG = 1 << 1

# Link cycles from one packet's acceptance to the next offer in the window abort case
EARLIEST = 8

# Faults of a 10-word packet from a port
LINK_LOST = 40
PORT_FAULTS = [
    ("tuser on the last word", {"build": {"tuser_word": 9}}),
    ("link lost after word 6", {"gap_after": 6}),
    ("tlast after 7 of 10 words", {"build": {"sent_words": 7}}),
]


def random_length(env):
    return env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)


def send_pairs(env, sources, outputs, count=1):
    for src in sources:
        for out in outputs:
            for _ in range(count):
                env.offer(env.new_packet(src, 1 << out, 0, random_length(env)))


async def read_gang_status(env):
    status = await env.read_reg(REG_GANG_STATUS)
    return status & STATUS_ACTIVE_MASK, (status >> STATUS_PENDING_SHIFT) & STATUS_ACTIVE_MASK


# Port into an output gang whose leader column cuts through

@cocotb.test()
async def test_port_to_cut_through_gang(dut):
    env = await ganged_env(dut, 3701, ONE_GANG, credit_delay=8, cycle_limit=40000)
    gang = gang_leaders(env)[0]
    ports = plain_ports(env)
    if not ports:
        env.error(f"store and forward: {describe(env)} has no port to send from")
        env.finish()
        return
    for column in endpoints(env):
        await set_column(env, column, 1)
    env.log.info("store and forward: %s, every output cuts through at one word or beat",
                 describe(env))

    # Send good packets of every size from each port into the gang
    for src in ports:
        for words in range(1, 11):
            env.offer(env.new_packet(src, 1 << gang, 0,
                                     max(MIN_BYTES, 32 * words - 4 * env.rng.randrange(8))))
    await env.drain(limit=8000, statistics=False)

    # Send errored packets to the gang and a port at once, one at a time
    # The gang must drop each one, because it stores a port's packet whole, while
    # the port column has already pushed it and sends it errored.
    for index, src in enumerate(ports):
        other = ports[(index + 1) % len(ports)] if len(ports) > 1 else None
        mask = (1 << gang) | ((1 << other) if other is not None else 0)
        for name, fault in PORT_FAULTS:
            packet = env.new_packet(src, mask, 0, MAX_BYTES, **fault.get("build", {}))
            if "gap_after" in fault:
                packet.gap_after = fault["gap_after"]
                packet.gap_cycles = LINK_LOST
            env.offer(packet)
            await env.drain(limit=4000, statistics=False)
            outcomes = {port: env.model.outcome_at(packet, port)
                        for port in packet.outputs(env.num_ports)}
            env.log.info("store and forward: port %d, %s, packet %d, outcomes %s", src, name,
                         packet.ident, outcomes)
            if outcomes[gang] != DROP_ERROR:
                env.error(f"port {src}, {name}: model predicts {outcomes[gang]} at gang {gang}, "
                          f"expected {DROP_ERROR}")
            if gang in packet.delivered:
                env.error(f"port {src}, {name}: packet {packet.ident} reached gang {gang}")

    # Raise the gang's threshold to two beats, which a port's packet passes long before its end
    await set_column(env, gang, 2)
    for src in ports:
        for words in (5, 9, 10):
            env.offer(env.new_packet(src, 1 << gang, 0, 32 * words))
    await env.drain(limit=8000, statistics=False)

    # Check that the gang still cuts through from itself and takes clean packets
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    env.finish()


# Switch window broken off by a late word

@cocotb.test()
async def test_switch_window_abort(dut):
    env = FabricEnv(dut, seed=3702, credit_delay=8, cycle_limit=40000)
    await env.start()
    leader = LANES * GROUP
    sender = leader + 1
    out = 0
    packets = knob("MCQ_ABORT_PACKETS", 24)
    spacing = 8

    # Commit the gang with one row of the group still sending to a port outside it
    await env.write_reg(REG_GANG, 1 << GROUP)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    env.gang_target = 1 << GROUP
    env.model.pending = {GROUP}
    env.log.info("window abort: group %d committed, row %d sends one-word packets to port %d, "
                 "each %d to %d link cycles after the last one was accepted", GROUP, sender, out,
                 EARLIEST, EARLIEST + spacing - 1)

    # Offer each packet shortly after the previous one was accepted, so that it meets the window
    switched = []
    streaming = True

    async def watch():
        while streaming:
            active, _ = await read_gang_status(env)
            if active & (1 << GROUP):
                switched.append(env.cycle)
                return

    watcher = cocotb.start_soon(watch())
    timeline = []
    for index in range(packets):
        packet = env.new_packet(sender, 1 << out, 0, MIN_BYTES)
        env.offer(packet)
        start = env.cycle
        while packet.in_cycle is None and env.cycle - start < 400:
            await RisingEdge(dut.link_clk)
        delay = EARLIEST + index % spacing
        await env.cycles(delay)
        timeline.append((packet.in_cycle, packet.delivered.get(out), delay))
        if switched:
            break
    ended = env.cycle
    streaming = False
    await watcher
    env.log.info("window abort: accepted, delivered and next offer per packet %s", timeline)
    if switched:
        env.error(f"group {GROUP} switched at link cycle {switched[0]} while row {sender} "
                  f"still sent, before {ended}")

    # Expect the switch once the row stays quiet
    waited = await env.wait_gangs()
    env.log.info("window abort: stream ended at link cycle %d, group %d ganged %d link cycles "
                 "later", ended, GROUP, waited)
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    env.finish()


# Link reset with each lane in turn behind or ahead of the others

def length_of_beats(env, beats):
    words = env.rng.randrange(LANES * (beats - 1) + 1, min(LANES * beats, 10) + 1)
    return max(MIN_BYTES, 32 * words - 4 * env.rng.randrange(8))


@cocotb.test()
async def test_link_reset_each_lane(dut):
    env = await ganged_env(dut, 3703, ONE_GANG, credit_delay=8, cycle_limit=100000)
    gang = gang_leaders(env)[0]
    ports = plain_ports(env)
    if len(ports) < 2:
        env.error(f"link reset: {describe(env)} leaves fewer than two ports to send to")
        env.finish()
        return
    offsets = range(1, knob("MCQ_RESET_OFFSETS", 12), 2)
    closed = 0
    env.log.info("link reset: %s, two gang packets back to back, the reset swept over their "
                 "first %d link cycles", describe(env), offsets.stop)

    # Skew one lane by the most the lanes may differ, then all others by it
    for lane in range(LANES):
        late = [4 if other == lane else 0 for other in range(LANES)]
        early = [0 if other == lane else 4 for other in range(LANES)]
        for skew in (late, early):
            env.set_lane_skew(gang // LANES, skew)
            for offset in offsets:
                first = env.new_packet(gang, 1 << ports[0], 0, length_of_beats(env, 3))
                second = env.new_packet(gang, 1 << ports[1], 0, length_of_beats(env, 2))
                env.offer(first)
                env.offer(second)
                await env.cycles(offset)
                cut = await link_reset(env)
                closed += len(cut)
                await env.drain(limit=4000, statistics=False)
            env.log.info("link reset: lanes skewed %s, %d gang packets closed so far", skew,
                         closed)

    # Check clean packets on every pair after the resets
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    env.finish()


# Link reset while one lane discards the rest of a long share

# Words past its share that the long lane sends, more than a reset lets through
DISCARD_EXTRA = 40

# Lane words past the share at which a reset lands with the lanes skewed
SKEWED_OFFSETS = (-1, 0, 2, 5)

# Link cycles after the other lanes' shares at which a reset lands
HELD_OFFSETS = (0, 3, 8)

# Words the long lane takes while the other lanes are held back
# The backlog outlasts a short reset, so the other lanes sit idle at their
# markers while the long lane still discards. It stays short of the 16-word
# FIFO, so that the long lane's tready never falls.
HELD_LEAD = 12

# Words that fill an ingress FIFO
FIFO_WORDS = 16


async def wait_lane_words(env, packet, row, words, limit=200):
    """Wait until a lane has accepted the given number of words of the packet."""
    start = env.cycle
    while packet.sent_cycle is None or (packet in env.inflight[row]
                                        and env.in_words[row] < words):
        if env.cycle - start > limit:
            raise WatchdogError(f"lane {row} took {env.in_words[row]} words of packet "
                                f"{packet.ident} in {limit} link cycles, {words} expected")
        await RisingEdge(env.dut.link_clk)


async def wait_lanes_done(env, packet, rows, limit=200):
    start = env.cycle
    while any(packet in env.inflight[row] for row in rows):
        if env.cycle - start > limit:
            raise WatchdogError(f"lanes {list(rows)} did not finish packet {packet.ident} in "
                                f"{limit} link cycles")
        await RisingEdge(env.dut.link_clk)


def lane_words(env, row, packet):
    """Words of the packet a lane has taken, None once its whole lane packet is in."""
    if packet.sent_cycle is None:
        return 0
    if packet not in env.inflight[row]:
        return None
    return env.in_words[row] if env.inflight[row][0] is packet else 0


async def reset_lanes(env, packets, rows, hold, short=False):
    """Reset the links for about `hold` link cycles and return each lane's words per packet.

    A packet whose every lane had its share in before the reset is closed by the
    switch with its length event, and the reset only ends a long lane's discard,
    so the link loss that cut_inputs gives it is taken back. A `short` reset is
    held `hold` link cycles after the first link edge that samples it.
    """
    dut = env.dut
    await Timer(env.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
    asserted = env.cycle
    if short:
        sampled = await env.assert_resets(dut.link_rst_n, within=1 + hold)
        hold = 1 + hold - sampled
    else:
        await env.assert_resets(dut.link_rst_n)
        await wait_ports_quiet(env)
    taken = [[lane_words(env, row, packet) for row in rows] for packet in packets]
    cut = cut_inputs(env)
    cut_port_outputs(env)
    for packet, words_in in zip(packets, taken):
        beats = beats_of(packet.declared_words)
        if packet in cut and all(words is None or words >= beats for words in words_in):
            packet.link_lost = False
            packet.in_cycle = env.cycle
    await env.cycles(hold)
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    dut.link_rst_n.value = 1
    released = env.cycle
    await env.wait_ready()
    env.log.info("link reset asserted after link cycle %d and released after link cycle %d, "
                 "ports ready at link cycle %d", asserted, released, env.cycle)
    return taken, cut


async def reset_during_discard(env, packet, rows, hold):
    taken, cut = await reset_lanes(env, [packet], rows, hold)
    return taken[0], packet in cut


class DiscardResets:
    """Link resets that meet a long lane of the gang, each followed by clean packets."""

    def __init__(self, env):
        self.env = env
        self.gang = gang_leaders(env)[0]
        self.group = self.gang // LANES
        self.rows = range(self.gang, self.gang + LANES)
        self.ports = plain_ports(env)
        self.outputs = [self.gang] + self.ports
        self.expected = {"IN_LENGTH": 0, "IN_LINK_LOSS": 0}
        self.cases = []

    async def run(self, lane, beats, offset, held, lead=HELD_LEAD, hold=None):
        """Reset the links while the lane sends a long share, then send clean packets."""
        env = self.env
        rows = self.rows
        out = self.outputs[len(self.cases) % len(self.outputs)]
        packet = long_lane(lane, DISCARD_EXTRA, beats)(env, self.gang, 1 << out)
        long_row = rows[lane]
        others = [row for row in rows if row != long_row]
        errors = len(env.errors)

        # Reset once the long lane is the offset past its share, in words or link cycles
        if held:
            for row in others:
                env.sources[row].pause = True
            env.offer(packet)
            await wait_lane_words(env, packet, long_row, lead)
            for row in others:
                env.sources[row].pause = False
            await wait_lanes_done(env, packet, others)
            await env.cycles(offset)
            if hold is None:
                hold = env.rng.randrange(3)
        else:
            env.offer(packet)
            await wait_lane_words(env, packet, long_row, beats + offset)
            if hold is None:
                hold = env.rng.randrange(8, 40)
        taken, closed = await reset_during_discard(env, packet, rows, hold)

        # Count a packet cut short on any lane as link loss, otherwise as a length error
        shares_in = all(words is None or words >= beats for words in taken)
        counter = "IN_LINK_LOSS" if closed and not shares_in else "IN_LENGTH"
        self.expected[counter] += 1

        # Expect clean packets on every lane after the reset
        env.offer(env.new_packet(self.gang, 1 << self.gang, 0, random_length(env)))
        env.offer(env.new_packet(self.gang, 1 << self.ports[len(self.cases) % len(self.ports)],
                                 0, random_length(env)))
        await env.drain(limit=4000, statistics=False)
        case = (f"lane {lane} long, {beats} beats, lane skew {env.gang_skews[self.group]}, "
                f"{f'other lanes held back for {lead} words, ' if held else ''}reset at "
                f"{offset:+d} {'link cycles' if held else 'words'} held {hold} link cycles, "
                f"lane words taken {taken}")
        self.cases.append(case)
        env.log.info("discard reset: %s, counted in %s", case, counter)
        if len(env.errors) > errors:
            env.log.error("discard reset: %s: traffic after the reset does not match the "
                          "model", case)
            return False
        return True

    async def finish(self, passing):
        """Check clean traffic on every pair, then the counters of the gang."""
        env = self.env
        if passing:
            send_pairs(env, endpoints(env), endpoints(env))
            await env.drain(limit=8000)
            for name, count in self.expected.items():
                seen = await env.read_reg(env.stats_address(self.gang, name))
                if seen != count:
                    env.error(f"discard reset: {name} of gang {self.gang} reads {seen}, "
                              f"expected {count}")
            env.log.info("discard reset: %d resets, %d counted in IN_LENGTH and %d in "
                         "IN_LINK_LOSS", len(self.cases), self.expected["IN_LENGTH"],
                         self.expected["IN_LINK_LOSS"])
        env.finish()


@cocotb.test()
async def test_link_reset_during_discard(dut):
    env = await ganged_env(dut, 3708, ONE_GANG, credit_delay=8, cycle_limit=100000)
    if not plain_ports(env):
        env.error(f"discard reset: {describe(env)} has no port to send to")
        env.finish()
        return
    resets = DiscardResets(env)
    env.log.info("discard reset: %s, one lane sends %d words past its share, the reset lands "
                 "%s lane words past it with the lanes skewed, or %s link cycles after the "
                 "other lanes held back for %d words", describe(env), DISCARD_EXTRA,
                 SKEWED_OFFSETS, HELD_OFFSETS, HELD_LEAD)

    # Make each lane in turn the long one, skewed 4 link cycles or held far ahead
    passing = True
    for lane in range(LANES):
        late = [4 if other == lane else 0 for other in range(LANES)]
        early = [0 if other == lane else 4 for other in range(LANES)]
        for skew in (late, early):
            env.set_lane_skew(resets.group, skew)
            for index, offset in enumerate(SKEWED_OFFSETS):
                beats = 1 + (lane + index) % 3
                if offset < 0:
                    beats = max(beats, 2)
                passing = passing and await resets.run(lane, beats, offset, held=False)
        env.set_lane_skew(resets.group, [0] * LANES)
        for index, offset in enumerate(HELD_OFFSETS):
            beats = 1 + (lane + index) % 3
            passing = passing and await resets.run(lane, beats, offset, held=True)
        if not passing:
            break
    await resets.finish(passing)


# Link reset while the long lane's FIFO is full

@cocotb.test()
async def test_link_reset_full_lane(dut):
    env = await ganged_env(dut, 3709, ONE_GANG, credit_delay=8, cycle_limit=100000)
    if not plain_ports(env):
        env.error(f"full lane reset: {describe(env)} has no port to send to")
        env.finish()
        return
    resets = DiscardResets(env)
    env.log.info("full lane reset: %s, one lane fills its FIFO with a one-beat share and "
                 "%d more words before the other lanes start, and the reset lands as they "
                 "finish", describe(env), DISCARD_EXTRA)

    # Delay the long lane by 0 to 4 link cycles, moving the reset against the core clock
    passing = True
    for lane in range(LANES):
        for delay in range(5):
            env.set_lane_skew(resets.group, [delay if other == lane else 0
                                             for other in range(LANES)])
            for hold in (1, 2, 3):
                passing = passing and await resets.run(lane, 1, 0, held=True,
                                                       lead=FIFO_WORDS, hold=hold)
        if not passing:
            break
    await resets.finish(passing)


# Link reset near a gang switch

class CoreCycles:
    """Counts core clock edges, so that an event can be placed on one of them."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.dut.core_clk)
        while True:
            await edge
            self.count += 1

    async def until(self, count):
        while self.count < count:
            await RisingEdge(self.dut.core_clk)

    def stop(self):
        self.task.cancel()


async def reset_links_at(env, core, when):
    """Assert the link reset at a core cycle, with a random phase, and release it."""
    dut = env.dut
    await core.until(when)
    await Timer(env.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
    asserted = core.count
    await env.assert_resets(dut.link_rst_n)
    await wait_ports_quiet(env)
    cut_inputs(env)
    cut_port_outputs(env)
    await env.cycles(env.rng.randrange(8, 16))
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    dut.link_rst_n.value = 1
    await env.wait_ready()
    return asserted


async def timed_switch(env, core, target, reset_after=None):
    """Gang or split the group, optionally with a link reset at a core cycle after the commit.

    Returns the core cycles from the commit to the first read that shows the switch,
    and the core cycle of the reset relative to the commit.
    """
    value = target << GROUP
    await env.write_reg(REG_GANG, value)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    committed = core.count
    env.gang_target = value
    env.model.pending = {GROUP}
    resetter = None
    if reset_after is not None:
        resetter = cocotb.start_soon(reset_links_at(env, core, committed + reset_after))

    # Read GANG_STATUS back to back until it shows the new state
    seen = None
    while core.count - committed < 2000:
        start = core.count
        active, pending = await read_gang_status(env)
        if ((active >> GROUP) & 1) == target and not (pending >> GROUP) & 1:
            seen = start - committed
            break
    if seen is None:
        env.error(f"group {GROUP} not switched to {target} within 2000 core cycles")
    reset_at = None
    if resetter is not None:
        reset_at = await resetter - committed
    await env.wait_gangs()
    return seen, reset_at


def send_through_group(env):
    """A packet each way between every input or output of the group and a port outside it."""
    rows = range(LANES * GROUP, LANES * GROUP + LANES)
    outside = [port for port in endpoints(env) if port not in rows]
    inside = [port for port in endpoints(env) if port in rows]
    for index, port in enumerate(inside):
        other = outside[(index + env.rng.randrange(len(outside))) % len(outside)]
        send_pairs(env, [port], [other])
        send_pairs(env, [other], [port])


@cocotb.test()
async def test_link_reset_near_switch(dut):
    env = FabricEnv(dut, seed=3704, credit_delay=8, cycle_limit=100000)
    await env.start()
    core = CoreCycles(dut)
    before = knob("MCQ_NEAR_BEFORE", 12)
    after = knob("MCQ_NEAR_AFTER", 6)

    # Time a gang and a split with no reset
    delays = {}
    for target in (1, 0):
        delays[target], _ = await timed_switch(env, core, target)
        send_through_group(env)
        await env.drain(limit=4000, statistics=False)
    env.log.info("near switch: GANG_STATUS shows a gang %s and a split %s core cycles after "
                 "the commit", delays[1], delays[0])
    if None in delays.values():
        env.finish()
        return

    # Sweep the link reset over the core cycles around each switch
    failed = []
    for offset in range(-before, after + 1):
        for target in (1, 0):
            errors = len(env.errors)
            when = max(0, delays[target] + offset)
            what = "gang" if target else "split"
            seen = reset_at = None
            try:
                seen, reset_at = await timed_switch(env, core, target, when)
                send_through_group(env)
                await env.drain(limit=4000, statistics=False)
                env.log.info("near switch: %s, link reset at core cycle %s after the commit, "
                             "switch read at %s", what, reset_at, seen)
            except WatchdogError as error:
                env.error(f"near switch: {what} with the link reset {offset} core cycles from "
                          f"the switch: {error}")
            if len(env.errors) > errors:
                failed.append((what, offset, reset_at, seen))
                env.log.error("near switch: %s with the link reset asserted at core cycle %s "
                              "after the commit, the switch read at %s: traffic through group "
                              "%d does not match the model, first %s", what, reset_at, seen,
                              GROUP, env.errors[errors:errors + 3])
                break
        if failed:
            break
    core.stop()
    env.log.info("near switch: link reset swept from %d to %d core cycles around the switch, "
                 "%d failed %s", -before, after, len(failed), failed)
    if not failed:
        await env.drain(limit=8000)
    env.finish()


# Gang switch held by a link reset

# Core cycles after the commit edge at which the link reset falls. The group can
# switch no earlier than 32 core cycles after the commit, once the ingresses have
# applied it and the group has stayed empty, so a fall up to 29 core cycles after
# takes hold before it could switch. The latest fall keeps one cycle in hand.
HELD_FALLS = (2, 12, 22, 25, 26, 27, 28)
HELD_FALL_LATEST = HELD_FALLS[-1]

# The switch sees link_rst_n through two flops in the core clock. Counting core
# edges from the last one before the pin moves, no switch may happen on edges
# fall + 3 to rise + 31, and rise + 32 is the first on which one may.
HOLD_FROM_FALL = 3
HOLD_TO_RISE = 32

# Gaps from a pulse's rise to the next fall, in core cycles. A fall up to 29
# core cycles after the rise holds the group from rise + 32 on, so no edge is
# left for a switch between two pulses, and one cycle is kept in hand.
PULSE_GAP_SHORTEST = 4
PULSE_GAP_LONGEST = HOLD_TO_RISE - HOLD_FROM_FALL - 1

# Minimum reset width of Resets, eight cycles of the slower clock (the link clock)
PULSE_WIDTH_PS = 8 * LINK_PERIOD_PS

# Picoseconds that a pin change keeps away from a core edge, so its core cycle is exact
EDGE_MARGIN_PS = 50

# Core cycles after the last release within which the group must show its switch
SWITCH_LIMIT = 2000

# Widest spacing of two GANG_STATUS reads, in core cycles. A read with no wait
# state takes 3 core cycles, and the switch is bounded only to the span between
# the last read that shows it pending and the first that shows it done.
POLL_LIMIT = 4


async def apb_at(env, core, address, value=None):
    """One APB access, a write when value is given, with the core edges that bound it.

    Returns (first, last, read data), with first and last as apb_transfer gives
    them, and fails the test on PSLVERR or a transfer given up.
    """
    data, error, waits, first, last = await apb_transfer(env, address, value, core=core)
    if waits > APB_LIMIT or error:
        env.error(f"APB access to {address:#05x} ended with {waits} wait states and PSLVERR "
                  f"{error}")
    return first, last, data


class HeldSwitch:
    """A gang change of the group with link resets over it and GANG_STATUS read throughout."""

    def __init__(self, env, core, target, what):
        self.env = env
        self.core = core
        self.target = target
        self.what = what
        self.committed = None
        self.windows = []
        self.reads = []
        self.resetting = True

    def when(self, count):
        return f"core cycle {count - self.committed}"

    async def commit(self):
        """Write GANG and GLOBAL_COMMIT, and keep the edge on which the commit takes effect."""
        env = self.env
        groups = (env.gang_target & ~(1 << GROUP)) | (self.target << GROUP)
        env.log.info("%s: commit %#x at link cycle %d", self.what, groups, env.cycle)
        await env.write_reg(REG_GANG, groups)
        _, last, _ = await apb_at(env, self.core, regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        self.committed = last + 1
        env.gang_target = groups
        env.model.pending = {GROUP}

    async def at_edge(self, count):
        """Wait for a core edge at or after the count, and stay on that edge."""
        await RisingEdge(self.env.dut.core_clk)
        while self.core.count < count:
            await RisingEdge(self.env.dut.core_clk)

    def phase(self, width=None):
        """A time after a core edge for a pin change, with the end of the width off an edge too."""
        while True:
            phase = self.env.rng.randrange(EDGE_MARGIN_PS, CORE_PERIOD_PS - EDGE_MARGIN_PS)
            if width is None:
                return phase
            end = (phase + width) % CORE_PERIOD_PS
            if EDGE_MARGIN_PS <= end <= CORE_PERIOD_PS - EDGE_MARGIN_PS:
                return phase

    async def fall(self, count, phase):
        env = self.env
        await self.at_edge(count)
        await Timer(phase, unit="ps")
        if any(env.inflight) or env.delayed:
            env.error(f"{self.what}: a packet is on a link when the link reset falls")
        env.dut.link_rst_n.value = 0
        env.in_reset = True
        self.windows.append([self.core.count, None])

    def rise(self):
        env = self.env
        env.eg_in_packet = [False] * env.num_ports
        env.in_reset = False
        env.dut.link_rst_n.value = 1
        self.windows[-1][1] = self.core.count

    async def hold(self, after, cycles):
        """Hold the link reset low for the given core cycles from a core cycle after the commit."""
        await self.fall(self.committed + after, self.phase())
        await self.at_edge(self.windows[-1][0] + cycles)
        await Timer(self.phase(), unit="ps")
        self.rise()
        self.resetting = False
        await self.env.wait_ready()

    async def pulses(self, after, count):
        """Pulses of the minimum width from a core cycle after the commit, gaps under 32 cycles."""
        env = self.env
        start = self.committed + after
        for _ in range(count):
            await self.fall(start, self.phase(PULSE_WIDTH_PS))
            await Timer(PULSE_WIDTH_PS, unit="ps")
            self.rise()
            start = self.windows[-1][1] + env.rng.randrange(PULSE_GAP_SHORTEST,
                                                            PULSE_GAP_LONGEST + 1)
        self.resetting = False
        await env.wait_ready()

    async def poll(self):
        """Read GANG_STATUS back to back until the group shows its new state."""
        while True:
            read = await apb_at(self.env, self.core, REG_GANG_STATUS)
            self.reads.append(read)
            status = read[2]
            active = status & STATUS_ACTIVE_MASK
            pending = (status >> STATUS_PENDING_SHIFT) & STATUS_ACTIVE_MASK
            if ((active >> GROUP) & 1) == self.target and not (pending >> GROUP) & 1:
                return
            if not self.resetting and self.core.count - self.windows[-1][1] > SWITCH_LIMIT:
                return

    def check(self):
        """Check the switch against the hold of every link reset, in core cycles."""
        env = self.env
        what = self.what
        old = 1 - self.target
        first_fall = self.windows[0][0]
        last_rise = self.windows[-1][1]

        # Check that the pulses leave no core edge for a switch between them
        for (_, rise), (fall, _) in zip(self.windows, self.windows[1:]):
            if fall + HOLD_FROM_FALL > rise + HOLD_TO_RISE:
                env.error(f"{what}: link reset falls {fall - rise} core cycles after the rise "
                          f"before it, which leaves the group edges to switch on")

        # Find the last read that shows the change pending and the first that shows it done
        pending_from = None
        switched_by = None
        widest = 0
        previous = None
        for first, last, status in self.reads:
            if previous is not None:
                widest = max(widest, last - previous)
            previous = last
            state = ((status >> GROUP) & 1, (status >> (STATUS_PENDING_SHIFT + GROUP)) & 1)
            if state == (old, 1):
                pending_from = first
            elif state == (self.target, 0):
                switched_by = last
                break
            else:
                env.error(f"{what}: GANG_STATUS read at {self.when(last)} shows group {GROUP} "
                          f"in state {state[0]} with pending {state[1]}, expected state {old} "
                          f"pending or state {self.target} done")
        if widest > POLL_LIMIT:
            env.error(f"{what}: GANG_STATUS reads up to {widest} core cycles apart, more than "
                      f"{POLL_LIMIT}, so the hold is not watched throughout")
        if None not in (pending_from, switched_by) and switched_by - pending_from > POLL_LIMIT:
            env.error(f"{what}: the reads bound the switch only to core cycles "
                      f"{pending_from - self.committed} to {switched_by - self.committed}, "
                      f"more than {POLL_LIMIT} apart")
        window = (f"link_rst_n fell at {self.when(first_fall)} after the commit and rose for "
                  f"the last time at {self.when(last_rise)} after {len(self.windows)} low "
                  f"period(s), so no switch from {self.when(first_fall + HOLD_FROM_FALL)} to "
                  f"{self.when(last_rise + HOLD_TO_RISE - 1)}")
        if switched_by is None:
            env.error(f"{what}: group {GROUP} not switched {SWITCH_LIMIT} core cycles after the "
                      f"last release, {window}")
            return None

        # Fail a switch whose reads put it inside the hold
        # The switch lies on an edge from pending_from to switched_by, and each bound is
        # compared with switched_by. A switch up to that span early, 3 core cycles with
        # reads of no wait state and never more than POLL_LIMIT, can therefore pass.
        if pending_from is None or pending_from < first_fall + HOLD_FROM_FALL:
            if switched_by < last_rise + HOLD_TO_RISE:
                env.error(f"{what}: group {GROUP} switched by {self.when(switched_by)}, with no "
                          f"read showing it pending after the reset took hold, so the hold "
                          f"cannot be checked ({window})")
        elif switched_by <= last_rise:
            env.error(f"{what}: group {GROUP} switched while the link reset was held, between "
                      f"{self.when(pending_from)} and {self.when(switched_by)}, {window}")
        elif switched_by < last_rise + HOLD_TO_RISE:
            env.error(f"{what}: group {GROUP} switched by {switched_by - last_rise} core "
                      f"cycles after link_rst_n rose (still pending {pending_from - last_rise} "
                      f"after), expected no switch before {HOLD_TO_RISE}, {window}")
        start = pending_from if pending_from is not None else self.committed
        env.log.info("%s: %d reads of GANG_STATUS at most %d core cycles apart, group %d "
                     "switched between %s and %s, %d to %d core cycles after the last rise, "
                     "%s", what, len(self.reads), widest, GROUP, self.when(start),
                     self.when(switched_by), start - last_rise, switched_by - last_rise, window)
        return switched_by - last_rise


async def change_held(env, core, target, what, drive):
    """Gang or split the group by the change procedure, with link resets over the switch."""
    rows = commit_tests.group_rows(GROUP)
    bits = commit_tests.group_bits(GROUP)

    # Stop all traffic of the group, wait for its counts and disable its ports
    if not env.quiet():
        env.error(f"{what}: traffic still runs at the gang commit")
    env.model.held_mask = bits
    env.held_rows = set(rows)
    await commit_tests.wait_group_quiet(env, rows)
    await env.write_enables(env.model.in_enable & ~bits, env.model.out_enable & ~bits)

    # Commit, then read GANG_STATUS throughout the link resets
    held = HeldSwitch(env, core, target, what)
    await held.commit()
    poller = cocotb.start_soon(held.poll())
    await drive(held)
    await poller
    after = held.check()

    # Follow the switch and enable the group in its new state
    await env.wait_gangs()
    enabled = 1 << (LANES * GROUP) if target else bits
    await env.write_enables(env.model.in_enable | enabled, env.model.out_enable | enabled)
    env.model.held_mask = 0
    env.held_rows = set()
    for adapter in env.adapters + list(env.gang_adapters.values()):
        adapter.blocked = False
    return after


async def traffic_after(env, what):
    """Send through the group in its new state and between every pair of endpoints."""
    send_through_group(env)
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    env.log.info("%s: traffic through %s checked", what, describe(env))


@cocotb.test()
async def test_switch_held_by_link_reset(dut):
    env = FabricEnv(dut, seed=3714, credit_delay=8, cycle_limit=200000)
    await env.start()
    if env.num_ports < 2 * LANES:
        env.error(f"held switch: {env.num_ports} ports leave no port outside group {GROUP}")
        env.finish()
        return
    core = CoreCycles(dut)
    held_cycles = knob("MCQ_HELD_CYCLES", 400)
    pulses = knob("MCQ_HELD_PULSES", 12)
    env.log.info("held switch: group %d ganged and split with link_rst_n falling %s core "
                 "cycles after the commit and held %d core cycles, then ganged and split under "
                 "%d pulses of %d link cycles with gaps of %d to %d core cycles", GROUP, HELD_FALLS,
                 held_cycles, pulses, PULSE_WIDTH_PS // LINK_PERIOD_PS, PULSE_GAP_SHORTEST,
                 PULSE_GAP_LONGEST)

    # Send traffic through the group as ports first
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000, statistics=False)

    # Gang and split the group under a long link reset, falling at each offset in turn
    seen = {}
    for after in HELD_FALLS:
        for target, what in ((1, "held gang"), (0, "held split")):
            seen[(what, after)] = await change_held(
                env, core, target, f"{what}, fall at {after}",
                lambda held, after=after: held.hold(after, held_cycles))
            await traffic_after(env, f"{what}, fall at {after}")

    # Gang it under pulses of the minimum width from the earliest fall, and split it from the latest
    for target, what, after in ((1, "pulsed gang", HELD_FALLS[0]),
                                (0, "pulsed split", HELD_FALL_LATEST)):
        seen[(what, after)] = await change_held(
            env, core, target, f"{what}, first fall at {after}",
            lambda held, after=after: held.pulses(after, pulses))
        await traffic_after(env, f"{what}, first fall at {after}")
    core.stop()
    env.log.info("held switch: switch seen this many core cycles after the last release %s",
                 {f"{what} falling at {after}": cycles for (what, after), cycles in seen.items()})
    env.finish()


# Descriptor double-bit error in a member crosspoint

@cocotb.test()
async def test_member_descriptor_stop(dut):
    env = await ganged_env(dut, 3705, ONE_GANG, credit_delay=8, cycle_limit=60000)
    env.stats_every_port = True
    gang = gang_leaders(env)[0]
    ports = plain_ports(env)
    cases = [("gang to gang", gang, gang, gang + 1, gang + 1)]
    if ports:
        cases += [("port to gang", ports[0], gang, ports[0], gang + 2),
                  ("gang to port", gang, ports[-1], gang + 3, ports[-1])]
    count = knob("MCQ_MEMBER_PACKETS", 48)
    await env.write_reg(regs.REG_INT_STATUS, regs.INT_MASK)

    for name, src, out, row, column in cases:
        # Store a bad descriptor in the member with the first packet
        await arm(env, row, column, regs.INJECT_TARGET_DESC, double=True)
        first = env.new_packet(src, 1 << out, 0, MAX_BYTES)
        env.offer(first)
        await env.drain(limit=4000, statistics=False)
        await expect_disarmed(env, f"{name}, descriptor error in member ({row}, {column})")

        # Send past the whole crosspoint, which a stopped member would hold up
        for _ in range(count):
            env.offer(env.new_packet(src, 1 << out, 0, random_length(env)))
        await env.drain(limit=8000, statistics=False)
        status = await env.read_reg(regs.REG_INT_STATUS)
        if status & (regs.INT_DESC_UNCORR | regs.INT_CORRECTED):
            env.error(f"{name}: INT_STATUS {status:#04x} after a descriptor error in member "
                      f"({row}, {column}), which is never read")

        # Drain the sending row without discard, which ends only with its crosspoints empty
        await drain_row(env, src, commit=False)
        env.log.info("descriptor stop: %s, member (%d, %d) took %d packets after its bad "
                     "descriptor and its row %d drained", name, row, column, count + 1, src)

    # Read every counter, the member columns' descriptor counts included
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    env.finish()


# Register walk over GANG and GANG_STATUS at two groups

@cocotb.test()
async def test_gang_register_walk(dut):
    env = FabricEnv(dut, seed=3706, credit_delay=8, cycle_limit=20000)
    await env.start()
    check = Check(env)
    groups = (1 << (env.num_ports // LANES)) - 1

    # Walk a one and a zero over every bit of GANG
    for bit in range(32):
        for value in (1 << bit, ~(1 << bit) & 0xFFFFFFFF):
            await check.write(REG_GANG, value)
            seen = await check.read(REG_GANG)
            check.check(seen == value & groups, f"GANG reads {seen:#x} after {value:#010x}, "
                        f"expected {value & groups:#x}")
    for strobes in (0x1, 0x2, 0x4, 0x8):
        await check.write(REG_GANG_STATUS, 0xFFFFFFFF, strobes)
        seen = await check.read(REG_GANG_STATUS)
        check.check(seen == 0, f"GANG_STATUS reads {seen:#x} after a write with strobes "
                    f"{strobes:04b}")
    env.log.info("register walk: GANG holds %#x of every bit written", groups)

    # Expect a GLOBAL_COMMIT without its go byte to commit nothing
    await check.write(REG_GANG, groups)
    for strobes in (0x7, 0x1, 0x0):
        await check.write(regs.REG_GLOBAL_COMMIT, 0xFFFFFFFF, strobes)
        await env.cycles(48)
        pending = await check.read(regs.REG_GLOBAL_PENDING)
        status = await check.read(REG_GANG_STATUS)
        check.check(pending == 0 and status == 0,
                    f"GLOBAL_COMMIT with strobes {strobes:04b} left GLOBAL_PENDING {pending:#x} "
                    f"and GANG_STATUS {status:#x}, expected no commit")

    # Commit with the go byte alone, which gangs every group
    await check.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO, 0x8)
    env.gang_target = groups
    env.model.pending = set(range(env.num_ports // LANES))
    pending = await check.read(regs.REG_GLOBAL_PENDING)
    status = await check.read(REG_GANG_STATUS)
    check.check(pending & GLOBAL_PENDING_GANG and status >> STATUS_PENDING_SHIFT == groups,
                f"GLOBAL_PENDING {pending:#x} and GANG_STATUS {status:#x} right after a commit "
                f"of {groups:#x}, expected every group pending")
    await env.wait_gangs()

    # Expect a link reset alone to keep the gangs
    await link_reset(env)
    for address, name in ((REG_GANG, "GANG"), (REG_GANG_STATUS, "GANG_STATUS")):
        seen = await check.read(address)
        check.check(seen == groups, f"{name} reads {seen:#x} after a link reset, expected "
                    f"{groups:#x}")
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    env.log.info("register walk: %d checks, %d failed", check.checks, check.failures)
    env.finish()


# Gang commit and split under load, probed on every link cycle

@cocotb.test()
async def test_commit_probes_every_cycle(dut):
    env = FabricEnv(dut, seed=3707, credit_delay=8, cycle_limit=200000)
    await env.start()
    leader = LANES * commit_tests.GROUP
    rows = commit_tests.group_rows(commit_tests.GROUP)
    others = [port for port in range(env.num_ports) if port not in rows]
    if not others:
        env.error(f"probes: {env.num_ports} ports leave no port outside the group")
        env.finish()
        return
    start = env.cycle
    for src in others:
        env.attach(src, stream(env, env.rng, src, others, "random", load=1.0, start=start))
    env.log.info("probes: ports %s at full load, a probe naming group %d offered on every link "
                 "cycle around each switch", others, commit_tests.GROUP)

    # Probe one link cycle apart instead of the spacing of the commit test
    spacing = commit_tests.PROBE_SPACING
    commit_tests.PROBE_SPACING = 1
    try:
        await commit_tests.change_group(env, 1, [1 << leader, 1 << (leader + 1)],
                                        [1 << leader, 1 << (leader + 3)])
        commit_tests.send_through(env, [leader], others, count=1)
        commit_tests.send_through(env, others, [leader], count=1)
        await commit_tests.wait_group_quiet(env, rows)
        await commit_tests.change_group(env, 0, [1 << leader, 1 << (leader + 2)],
                                        [1 << leader, 1 << (leader + 2)])
    finally:
        commit_tests.PROBE_SPACING = spacing
    commit_tests.send_through(env, rows, others[:2], count=1)
    flush_queues(env, others)
    await env.drain(limit=20000)
    env.finish()


# Link reset while a long lane discards and the other lanes send the next packet

# Words of the next packet taken on lane 0 when the reset lands, None once every
# other lane has taken its whole share
BEHIND_POINTS = (1, 2, 3, None)

# Lane skews of the other lanes, turned over the cases
BEHIND_SKEWS = ([0, 0, 0, 0], [0, 4, 2, 1], [4, 0, 1, 3], [2, 3, 4, 0])


async def wait_next_words(env, packet, row, words, limit=400):
    """Wait until a lane has taken the given words of a packet queued behind another."""
    start = env.cycle
    while lane_words(env, row, packet) is not None and lane_words(env, row, packet) < words:
        if env.cycle - start > limit:
            raise WatchdogError(f"lane {row} took {lane_words(env, row, packet)} words of "
                                f"packet {packet.ident} in {limit} link cycles, {words} expected")
        await RisingEdge(env.dut.link_clk)


async def reset_behind_discard(env, resets, lane, beats, next_beats, point, hold):
    """Reset the links while a lane discards a long share and the others run one packet ahead."""
    rows = resets.rows
    long_row = rows[lane]
    others = [row for row in rows if row != long_row]
    out = resets.outputs[len(resets.cases) % len(resets.outputs)]

    # Send both packets to one output, so that they leave the adapter in order
    first = long_lane(lane, DISCARD_EXTRA, beats)(env, resets.gang, 1 << out)
    following = env.new_packet(resets.gang, 1 << out, 0, length_of_beats(env, next_beats))
    errors = len(env.errors)
    env.offer(first)
    env.offer(following)
    if point is None:
        await wait_next_words(env, following, others[0], 1)
        await wait_lanes_done(env, following, others)
    else:
        await wait_next_words(env, following, rows[0], point)
    discarding = lane_words(env, long_row, first)
    taken, cut = await reset_lanes(env, [first, following], rows, hold)

    # Count each packet the reset closed, by its own length event if its shares were in
    for packet in (first, following):
        if packet in cut:
            resets.expected["IN_LINK_LOSS" if packet.link_lost else "IN_LENGTH"] += 1
        elif packet is first:
            resets.expected["IN_LENGTH"] += 1

    # Expect clean packets on every lane after the reset
    env.offer(env.new_packet(resets.gang, 1 << resets.gang, 0, random_length(env)))
    env.offer(env.new_packet(resets.gang, 1 << resets.ports[-1], 0, random_length(env)))
    await env.drain(limit=4000, statistics=False)
    where = "the other lanes done" if point is None else f"word {point} on lane 0"
    case = (f"lane {lane} long with {beats} beats and {discarding} words in, next packet of "
            f"{next_beats} beats at {where}, lane skew {env.gang_skews[resets.group]}, held "
            f"{hold} link cycles, lane words taken {taken[0]} and {taken[1]}, "
            f"closed {[packet.ident for packet in cut]}")
    resets.cases.append(case)
    env.log.info("behind discard: %s", case)
    if len(env.errors) > errors:
        env.log.error("behind discard: %s: traffic after the reset does not match the model",
                      case)
        return False
    return True


@cocotb.test()
async def test_link_reset_behind_discard(dut):
    env = await ganged_env(dut, 3710, ONE_GANG, credit_delay=8, cycle_limit=200000)
    if not plain_ports(env):
        env.error(f"behind discard: {describe(env)} has no port to send to")
        env.finish()
        return
    resets = DiscardResets(env)
    env.log.info("behind discard: %s, one member lane sends %d words past its share while "
                 "the others take the next packet, and the reset lands at %s of it",
                 describe(env), DISCARD_EXTRA, BEHIND_POINTS)

    # Make each member lane in turn the long one, the next packet 1 to 3 beats long
    passing = True
    index = 0
    for lane in range(1, LANES):
        for next_beats in (1, 2, 3):
            for point in BEHIND_POINTS:
                if point is not None and point > next_beats:
                    continue
                skew = BEHIND_SKEWS[index % len(BEHIND_SKEWS)]
                env.set_lane_skew(resets.group, skew[lane:] + skew[:lane])
                beats = 1 + index % 3
                hold = (1, 3, 12)[index % 3]
                index += 1
                passing = passing and await reset_behind_discard(env, resets, lane, beats,
                                                                 next_beats, point, hold)
        if not passing:
            break
    env.set_lane_skew(resets.group, [0] * LANES)
    await resets.finish(passing)


# Input disable at the last beat of a gang packet

# Core cycles from the late lane's second last word to the start of the disable
# write, for a lane short by a gap and by an early tlast
DISABLE_DELAYS = {"gap": range(8), "tlast": range(3)}

IN_COUNTERS = ("IN_DISABLED", "IN_LINK_LOSS", "IN_LENGTH")


async def read_in_counters(env, port):
    return {name: await env.read_reg(env.stats_address(port, name)) for name in IN_COUNTERS}


async def disable_at_last_beat(env, core, lane, kind, late_lane, delay):
    """Disable the gang while its packet waits for the late lane's last word, one lane short."""
    gang = gang_leaders(env)[0]
    group = gang // LANES
    rows = range(gang, gang + LANES)
    ports = plain_ports(env)
    beats = 2 + delay % 2
    out = ports[delay % len(ports)]
    if kind == "gap":
        packet = lane_gap(lane, beats - 1, 3, beats)(env, gang, 1 << out)
    else:
        packet = short_lane(lane, beats - 1, beats)(env, gang, 1 << out)
    env.set_lane_skew(group, [4 if row == rows[late_lane] else 0 for row in rows])
    before = await read_in_counters(env, gang)

    # Disable a set number of core cycles after the late lane's second last word
    env.offer(packet)
    await wait_next_words(env, packet, rows[late_lane], beats - 1)
    start = core.count
    await core.until(start + delay)
    enables = everyone(env) & ~(1 << gang)
    await env.write_reg(regs.REG_IN_ENABLE, enables)
    env.model.in_enable = enables
    written = env.cycle
    await wait_accepted(env, [packet], limit=400)
    await env.cycles(ENABLE_RACE)
    after = await read_in_counters(env, gang)
    moved = {name: after[name] - before[name] for name in IN_COUNTERS}

    # Take the outcome the write allows, the header within the race window of it
    # The header may see either enable, and a header that saw the old one leaves the
    # packet to close by the disable or by its own lane event.
    if moved == {"IN_DISABLED": 1, "IN_LINK_LOSS": 0, "IN_LENGTH": 0}:
        packet.outcome = DROP_DISABLED
        seen = "dropped at the header"
    elif moved == {"IN_DISABLED": 0, "IN_LINK_LOSS": 1, "IN_LENGTH": 0}:
        packet.outcome = DROP_ERROR
        packet.link_lost = True
        seen = "closed as link loss"
    elif kind == "tlast" and moved == {"IN_DISABLED": 0, "IN_LINK_LOSS": 0, "IN_LENGTH": 1}:
        packet.outcome = DROP_ERROR
        seen = "closed by its length event"
    else:
        seen = f"counted {moved}"
        env.error(f"input disable: lane {lane} short by a {kind} and lane {late_lane} late, "
                  f"packet {packet.ident} counted {moved}, expected one of IN_DISABLED, "
                  f"IN_LINK_LOSS or, for an early tlast, IN_LENGTH")
    env.log.info("input disable: lane %d short by a %s, lane %d late, %d beats, write %d core "
                 "cycles after the late lane's second last word ended at link cycle %d, "
                 "packet %d %s", lane, kind, late_lane, beats, delay, written, packet.ident, seen)

    # Recover the gang by a drain, an adapter reset and the enable
    drain = await drain_row(env, gang, commit=True, resume=False, in_step=False)
    await env.write_reg(regs.REG_IN_ENABLE, everyone(env))
    env.model.in_enable = everyone(env)
    await drain.resume()
    env.offer(env.new_packet(gang, 1 << out, 0, random_length(env)))
    await env.drain(limit=4000, statistics=False)
    if packet.delivered:
        env.error(f"input disable: packet {packet.ident} open at the disable was delivered")
    return seen


@cocotb.test()
async def test_input_disable_last_beat(dut):
    env = await ganged_env(dut, 3711, ONE_GANG, credit_delay=8, cycle_limit=100000)
    if not plain_ports(env):
        env.error(f"last beat disable: {describe(env)} has no port to send to")
        env.finish()
        return
    core = CoreCycles(dut)
    seen = Counter()
    env.log.info("last beat disable: %s, one lane short before its last word and another 4 "
                 "link cycles late, the disable written %s core cycles after the late lane's "
                 "second last word", describe(env),
                 {kind: list(delays) for kind, delays in DISABLE_DELAYS.items()})

    # Sweep the disable over the last beat, each lane short in turn
    for lane in range(LANES):
        late_lane = (lane + 1 + lane % 2) % LANES
        for kind, delays in DISABLE_DELAYS.items():
            for delay in delays:
                seen[await disable_at_last_beat(env, core, lane, kind, late_lane, delay)] += 1
    core.stop()
    env.set_lane_skew(gang_leaders(env)[0] // LANES, [0] * LANES)
    env.log.info("last beat disable: outcomes %s", dict(seen))
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    env.finish()


# Link resets of a few link cycles

# Link cycles the reset is held after the first link edge that samples it, short
# enough that the link side pushes few reset markers
SHORT_HOLDS = (1, 2, 3)


async def short_reset_case(env, lane, hold, make, wait_lane):
    """Send a gang packet and the next one, and reset the links once one lane has its frame in."""
    gang = gang_leaders(env)[0]
    rows = range(gang, gang + LANES)
    ports = plain_ports(env)
    out = ports[lane % len(ports)]
    first = make(env, gang, 1 << out)
    following = env.new_packet(gang, 1 << out, 0, length_of_beats(env, 2))
    errors = len(env.errors)
    env.offer(first)
    env.offer(following)
    if wait_lane:
        await wait_next_words(env, first, rows[lane], 1)
        while first in env.inflight[rows[lane]]:
            await RisingEdge(env.dut.link_clk)
    else:
        while first.sent_cycle is None:
            await RisingEdge(env.dut.link_clk)
    taken, cut = await reset_lanes(env, [first, following], rows, hold, short=True)

    # Expect the next packets whole on every lane
    env.offer(env.new_packet(gang, 1 << out, 0, random_length(env)))
    await env.drain(limit=2000, statistics=False)
    skew = env.gang_skews.get(gang // LANES, [0] * LANES)
    case = (f"lane skew {skew}, link reset held {hold} link cycles after its first edge, "
            f"lane words of packets {first.ident} and {following.ident} taken {taken[0]} and "
            f"{taken[1]}, closed {[packet.ident for packet in cut]}")
    if len(env.errors) > errors:
        env.log.error("short reset: %s: traffic after the reset does not match the model, "
                      "first %s", case, env.errors[errors:errors + 3])
        return False
    env.log.info("short reset: %s", case)
    return True


def one_beat(env, src, mask):
    return env.new_packet(src, mask, 0, length_of_beats(env, 1))


@cocotb.test()
async def test_short_reset_lane_ahead(dut):
    env = await ganged_env(dut, 3712, ONE_GANG, credit_delay=8, cycle_limit=100000)
    group = gang_leaders(env)[0] // LANES
    env.log.info("short reset: %s, one lane 4 link cycles ahead takes its word of a one-beat "
                 "packet, and the links reset for %s link cycles before the others start",
                 describe(env), SHORT_HOLDS)

    # Put each lane in turn ahead of the others
    passing = True
    for lane in range(LANES):
        env.set_lane_skew(group, [0 if other == lane else 4 for other in range(LANES)])
        for hold in SHORT_HOLDS:
            passing = passing and await short_reset_case(env, lane, hold, one_beat, True)
        if not passing:
            break
    env.set_lane_skew(group, [0] * LANES)
    if passing:
        send_pairs(env, endpoints(env), endpoints(env))
        await env.drain(limit=8000)
    env.finish()


@cocotb.test()
async def test_short_reset_resend(dut):
    env = await ganged_env(dut, 3713, ONE_GANG, credit_delay=8, cycle_limit=100000)
    cases = [
        ("tlast on its first word of three", lambda lane: short_lane(lane, 1, 3)),
        ("gap after its first word", lambda lane: lane_gap(lane, 1, 2, 3)),
        ("two words over its share of one", lambda lane: long_lane(lane, 2, 1)),
    ]
    env.log.info("short reset: %s, a gang packet with a lane event is offered as the links "
                 "reset for %s link cycles, and sent again whole", describe(env), SHORT_HOLDS)

    # Reset before any word moves, so the packet is sent again after the reset
    passing = True
    for index, (name, make) in enumerate(cases):
        lane = 1 + index
        for hold in SHORT_HOLDS:
            env.log.info("short reset: lane %d, %s, held %d link cycles", lane, name, hold)
            passing = passing and await short_reset_case(env, lane, hold, make(lane), False)
        if not passing:
            break
    if passing:
        send_pairs(env, endpoints(env), endpoints(env))
        await env.drain(limit=8000)
    env.finish()
