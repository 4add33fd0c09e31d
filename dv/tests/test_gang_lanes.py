"""Lane events at the ingress of a gang, each followed by packets checked word for word."""

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame

from fabric_env import LINK_PERIOD_PS, WatchdogError, knob
from gang import LANES, beats_of, split_packet
from latency import set_column
from mcq_defs import MAX_BYTES, MIN_BYTES, WORD_W
from mcq_regs import regs
from model import DELIVER, DELIVER_ERRORED, DROP_ERROR, words_of
from test_gang_traffic import (ONE_GANG, describe, endpoints, gang_leaders, ganged_env,
                               plain_ports)
from traffic import stream

GOOD_BETWEEN = 2


def good_packet(env, src, out):
    return env.new_packet(src, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4))


def length_of_beats(rng, beats):
    """A random length whose packet takes the given number of beats."""
    words = rng.randrange(LANES * (beats - 1) + 1, min(LANES * beats, words_of(MAX_BYTES)) + 1)
    return max(MIN_BYTES, 32 * words - rng.randrange(0, 32, 4))


# Lane frame makers, each returning a packet from the gang with its lane frames edited
def short_lane(lane, kept, beats):
    def make(env, src, mask):
        packet = env.new_packet(src, mask, 0, length_of_beats(env.rng, beats))
        frames = split_packet(packet)
        data, user = frames[lane]
        frames[lane] = (data[:kept], user[:kept])
        packet.lane_frames = frames
        return packet
    return make


def long_lane(lane, extra, beats):
    def make(env, src, mask):
        packet = env.new_packet(src, mask, 0, length_of_beats(env.rng, beats))
        frames = split_packet(packet)
        data, user = frames[lane]
        frames[lane] = (data + [env.rng.getrandbits(WORD_W) for _ in range(extra)],
                        user + [0] * extra)
        packet.lane_frames = frames
        return packet
    return make


def lane_gap(lane, after, cycles, beats):
    def make(env, src, mask):
        packet = env.new_packet(src, mask, 0, length_of_beats(env.rng, beats))
        packet.lane_gaps = {lane: (after, cycles)}
        return packet
    return make


def lane_tuser(lane, index, beats):
    def make(env, src, mask):
        packet = env.new_packet(src, mask, 0, length_of_beats(env.rng, beats))
        frames = split_packet(packet)
        frames[lane][1][index] = 1
        packet.lane_frames = frames
        return packet
    return make


def wrong_length(declared, sent):
    def make(env, src, mask):
        return env.new_packet(src, mask, 0, declared, sent_words=sent)
    return make


def lane_cases(rng, lane):
    """Every lane event on one lane, with packet sizes drawn for the lane."""
    return [
        (f"lane {lane}: tlast on its first word of three", short_lane(lane, 1, 3)),
        (f"lane {lane}: tlast on its second word of three", short_lane(lane, 2, 3)),
        (f"lane {lane}: tlast on its first word of two", short_lane(lane, 1, 2)),
        (f"lane {lane}: one word over its share of one", long_lane(lane, 1, 1)),
        (f"lane {lane}: two words over its share of {2 + lane % 2}",
         long_lane(lane, 2, 2 + lane % 2)),
        (f"lane {lane}: gap after its first word", lane_gap(lane, 1, rng.randrange(1, 4), 3)),
        (f"lane {lane}: gap after its second word", lane_gap(lane, 2, 2, 3)),
        (f"lane {lane}: link lost after its first word of two", lane_gap(lane, 1, 40, 2)),
        (f"lane {lane}: link lost after its second word", lane_gap(lane, 2, 40, 3)),
        (f"lane {lane}: tuser on its word {lane % 3}", lane_tuser(lane, lane % 3, 3)),
    ]


HEADER_CASES = [
    ("header says 1 beat, 10 words sent", wrong_length(96, 10)),
    ("header says 3 beats, 4 words sent", wrong_length(MAX_BYTES, 4)),
    ("header says 2 beats, 9 words sent", wrong_length(160, 9)),
    ("header says 3 beats, 5 words sent", wrong_length(288, 5)),
    ("header says 1 beat, 8 words sent", wrong_length(32, 8)),
]


async def run_cases(env, src, cases, outputs, expect=DROP_ERROR, settle=False):
    """Send each faulty packet between good ones, alternating the outputs, then drain.

    With `settle`, the switch is drained before each faulty packet, so that it meets
    empty crosspoints as a cut-through prediction needs.
    """
    for index, (name, make) in enumerate(cases):
        out = outputs[index % len(outputs)]
        if settle:
            await env.drain(limit=8000, statistics=False)
        else:
            for _ in range(GOOD_BETWEEN):
                env.offer(good_packet(env, src, out))
        packet = make(env, src, 1 << out)
        predicted = env.model.predict(packet)
        if predicted != DROP_ERROR:
            env.error(f"case {name}: model predicts {predicted}, expected {DROP_ERROR}")
        env.offer(packet)
        lanes = [len(data) for data, _ in split_packet(packet)]
        env.log.info("case %s: packet %d of %d words (%d beats) to output %d, lane words %s",
                     name, packet.ident, packet.declared_words,
                     beats_of(packet.declared_words), out, lanes)
        for _ in range(GOOD_BETWEEN):
            env.offer(good_packet(env, src, out))
        if settle:
            await env.drain(limit=8000, statistics=False)
            outcome = env.model.outcome_at(packet, out)
            if outcome != expect:
                env.error(f"case {name}: model predicts {outcome} at output {out}, the case "
                          f"expects {expect}")
            if expect == DELIVER_ERRORED and out not in packet.delivered:
                env.error(f"case {name}: packet {packet.ident} not delivered errored")
        else:
            await env.cycles(40)
    await env.drain(limit=20000)


@cocotb.test()
async def test_lane_events(dut):
    env = await ganged_env(dut, 3201, ONE_GANG, credit_delay=8, cycle_limit=200000)
    env.set_lane_skew(0, "random")
    outputs = endpoints(env)
    env.log.info("lane events: %s, lanes skewed at random, store-and-forward, outputs %s",
                 describe(env), outputs)

    # Run every event on each lane in turn, then the header length cases
    for lane in range(LANES):
        env.log.info("lane events: lane %d", lane)
        await run_cases(env, 0, lane_cases(env.rng, lane), outputs)
    env.log.info("lane events: headers whose length disagrees with the lanes")
    await run_cases(env, 0, HEADER_CASES, outputs)

    # Send clean traffic from every input to every output
    for src in outputs:
        for out in outputs:
            env.offer(good_packet(env, src, out))
    await env.drain(limit=8000)
    env.finish()


@cocotb.test()
async def test_lane_events_cut_through(dut):
    """Errored packets that cut through, so their filler words are seen at the outputs."""
    env = await ganged_env(dut, 3202, ONE_GANG, credit_delay=8, cycle_limit=200000)
    outputs = endpoints(env)
    for column in outputs:
        await set_column(env, column, 1)
    env.log.info("lane events: %s, every output cuts through at 1 word or beat", describe(env))

    # Keep two lane words before each event, because a gang column's threshold is a beat
    cases = []
    for lane in range(LANES):
        cases += [
            (f"lane {lane}: tlast on its second word of three", short_lane(lane, 2, 3)),
            (f"lane {lane}: one word over its share of two", long_lane(lane, 1, 2)),
            (f"lane {lane}: gap after its second word", lane_gap(lane, 2, 3, 3)),
            (f"lane {lane}: link lost after its second word", lane_gap(lane, 2, 40, 3)),
            (f"lane {lane}: tuser on its last word", lane_tuser(lane, 2, 3)),
        ]
    await run_cases(env, 0, cases, outputs, expect=DELIVER_ERRORED, settle=True)

    # Take the ports only for one word on a lane, which is four packet words there
    ports = plain_ports(env)
    if ports:
        cases = [(f"lane {lane}: tlast on its first word of three", short_lane(lane, 1, 3))
                 for lane in range(LANES)]
        cases.append(("header says 3 beats, 4 words sent", wrong_length(MAX_BYTES, 4)))
        await run_cases(env, 0, cases, ports, expect=DELIVER_ERRORED, settle=True)
    env.finish()


# Link reset with the lanes of the gangs skewed

def lane_started(env, row, packet):
    return bool(env.inflight[row]) and env.inflight[row][0] is packet and env.in_words[row] > 0


def cut_inputs(env):
    """Restart every input at a packet boundary once a link reset has taken effect.

    A port's open packet is closed as for link loss. A gang packet whose header had
    moved on lane 0 is closed on every lane, and its frames still on the links are
    dropped. Every other gang packet is sent again whole on every lane, because the
    switch never opened it and drops its words on the other lanes at their reset
    markers.
    """
    cut = []
    for port in range(env.num_ports):
        if env.is_ganged(port):
            continue
        if env.in_packet[port] and env.inflight[port]:
            cut.append(env.inflight[port].popleft())
            env.sources[port].assert_reset(True)
            env.sources[port].assert_reset(False)
        env.in_packet[port] = False
        env.in_words[port] = 0

    for group in sorted(env.gangs):
        rows = range(LANES * group, LANES * group + LANES)
        packets = []
        for row in rows:
            for packet in env.inflight[row]:
                if packet not in packets:
                    packets.append(packet)
        # Find the packets whose header had moved, before any lane is touched
        header = rows[0]
        opened = [packet for packet in packets
                  if lane_started(env, header, packet) or packet not in env.inflight[header]]
        kept = [packet for packet in packets if packet not in opened]
        cut += opened
        for row in rows:
            env.inflight[row] = type(env.inflight[row])(kept)
        for packet in kept:
            packet.lanes_open = LANES

        # Clear the lane links and send the packets that were not opened again
        env.delayed = type(env.delayed)((due, row, frame) for due, row, frame in env.delayed
                                        if row not in rows)
        for row in rows:
            source = env.sources[row]
            source.assert_reset(True)
            source.clear()
            source.assert_reset(False)
            env.in_packet[row] = False
            env.in_words[row] = 0
        for packet in kept:
            for row, (data, user) in zip(rows, split_packet(packet)):
                env.sources[row].send_nowait(AxiStreamFrame(tdata=list(data), tuser=list(user)))

    for packet in cut:
        packet.link_lost = True
        if packet.outcome == DELIVER:
            packet.outcome = DROP_ERROR
    return cut


def cut_port_outputs(env):
    """Lose the rest of every packet that a port output had started."""
    cuts = {port: env.eg_ident[port] for port in range(env.num_ports)
            if env.eg_in_packet[port] and not env.is_ganged(port)}
    for port in cuts:
        env.sinks[port].assert_reset(True)
        env.sinks[port].assert_reset(False)
    env.scoreboard.link_reset(cuts)
    return cuts


async def wait_ports_quiet(env, limit=32):
    for _ in range(limit):
        await RisingEdge(env.dut.link_clk)
        if int(env.dut.s_axis_tready.value) == 0 and int(env.dut.m_axis_tvalid.value) == 0:
            return
    raise WatchdogError(f"ports still move words {limit} link cycles into the link reset")


async def link_reset(env, gang_outputs=None):
    """Assert and release the link reset, restarting the inputs and cutting the outputs.

    `gang_outputs` cuts the lanes of output gangs; without it no gang output may be
    inside a packet.
    """
    dut = env.dut
    await Timer(env.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
    await env.assert_resets(dut.link_rst_n)
    await wait_ports_quiet(env)
    cut = cut_inputs(env)
    cuts = cut_port_outputs(env)
    if gang_outputs is not None:
        gang_outputs()
    else:
        for port in range(env.num_ports):
            if env.is_ganged(port) and env.eg_in_packet[port]:
                env.error(f"link reset: output lane {port} inside a packet, not handled here")
    env.log.info("link reset at link cycle %d: packets %s cut at the inputs, outputs %s cut",
                 env.cycle, [packet.ident for packet in cut], sorted(cuts))
    await env.cycles(env.rng.randrange(8, 40))
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    dut.link_rst_n.value = 1
    await env.wait_ready()
    return cut


@cocotb.test()
async def test_link_reset_skewed(dut):
    env = await ganged_env(dut, 3203, ONE_GANG, credit_delay=8, cycle_limit=100000)
    ports = plain_ports(env)
    if not ports:
        env.error("link reset: the build has no port outside the gang to send to")
        env.finish()
        return
    length = knob("MCQ_RESET_CYCLES", 600)
    resets = knob("MCQ_GANG_RESETS", 4)
    skews = [[0, 4, 2, 1], [4, 0, 0, 3], "random", [0, 0, 0, 4]]

    # Send from the gang and the ports to the ports, the lanes skewed
    # The output gang stays idle, because a link reset cuts its lanes apart.
    closed = []
    for index in range(resets):
        skew = skews[index % len(skews)]
        env.set_lane_skew(0, skew)
        start = env.cycle
        for src in [0] + ports:
            env.attach(src, stream(env, env.rng, src, ports, "random", load=0.9, start=start,
                                   stop=start + length))
        await env.cycles(env.rng.randrange(length // 4, 3 * length // 4))
        env.log.info("link reset %d: lanes skewed %s", index, skew)
        cut = await link_reset(env)
        closed += [packet for packet in cut if packet.src == 0]
        await env.drain(limit=20000)

    # Check clean packets through every pair after the resets
    for src in [0] + ports:
        for out in endpoints(env):
            env.offer(good_packet(env, src, out))
    await env.drain(limit=8000)
    env.log.info("link reset: %d gang packets closed by the resets, %d packets cut at the "
                 "outputs", len(closed), env.scoreboard.lost_to_reset)
    env.finish()



# Link resets in a row while one lane's FIFO is full

# Words past its share that the full lane sends, more than its 16-word FIFO holds
FULL_EXTRA = 40

# Link cycles in which a lane offers a word and tready stays low, taken as a full FIFO
FULL_CYCLES = 6

# Resets in a row, and link cycles from one release to the next reset
RESET_COUNTS = (3, 4, 5, 6)
RESET_SPACINGS = (1, 4, 30)

# Link cycles a reset is held past the ports' quiet, beyond the synchronizer
SYNC_HOLD = (4, 5, 6)


def lane_ready(env, row):
    return (int(env.dut.s_axis_tready.value) >> row) & 1


async def wait_lane_full(env, row, limit=200):
    """Wait until the lane offers a word and is refused for FULL_CYCLES link cycles."""
    start = env.cycle
    refused = 0
    while refused < FULL_CYCLES:
        if env.cycle - start > limit:
            raise WatchdogError(f"lane {row} not full {limit} link cycles after its share "
                                f"started, {env.in_words[row]} words taken")
        await RisingEdge(env.dut.link_clk)
        offered = (int(env.dut.s_axis_tvalid.value) >> row) & 1
        refused = refused + 1 if offered and not lane_ready(env, row) else 0


async def pulse_link_reset(env, hold, during=None, short=False):
    """Assert the link reset, hold it `hold` link cycles past the ports' quiet, and release it.

    Unlike link_reset this does not wait for every tready, because a full lane
    stays refused while its markers are owed. `during` runs once the inputs
    are cut. A `short` pulse is released `hold` link cycles after the first
    link edge that samples it, so that it can end before the reset takes effect.
    """
    dut = env.dut
    await Timer(env.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
    if short:
        sampled = await env.assert_resets(dut.link_rst_n, within=1 + hold)
        hold = 1 + hold - sampled
    else:
        await env.assert_resets(dut.link_rst_n)
        await wait_ports_quiet(env)
    cut = cut_inputs(env)
    cut_port_outputs(env)
    if during is not None:
        during()
    await env.cycles(hold)
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    dut.link_rst_n.value = 1
    return cut


class ReleaseWatch:
    """Flags every tready that is high in the first link cycle after a link reset."""

    def __init__(self, env):
        self.env = env
        self.early = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        was_low = False
        while True:
            await RisingEdge(dut.link_clk)
            low = not int(dut.link_rst_n.value)
            ready = int(dut.s_axis_tready.value)
            if was_low and not low and ready:
                self.early.append(self.env.cycle)
                self.env.error(f"tready {ready:#x} high in the first link cycle after the "
                               f"link reset was released")
            was_low = low

    def stop(self):
        self.task.cancel()


class FullLaneResets:
    """Link resets in a row on a gang whose one lane is full, each run followed by clean packets."""

    def __init__(self, env):
        self.env = env
        self.gang = gang_leaders(env)[0]
        self.rows = range(self.gang, self.gang + LANES)
        self.ports = plain_ports(env)
        self.outputs = [self.gang] + self.ports
        self.watch = ReleaseWatch(env)
        self.cases = []

    def load_lane(self, lane):
        """Offer a packet with a long share on the lane, to the gang or a port in turn."""
        env = self.env
        out = self.outputs[len(self.cases) % len(self.outputs)]
        env.offer(long_lane(lane, FULL_EXTRA, 1)(env, self.gang, 1 << out))

    async def run(self, lane, count, spacing):
        env = self.env
        full_row = self.rows[lane]
        others = [row for row in self.rows if row != full_row]
        errors = len(env.errors)

        # Hold the other lanes back and fill the lane's FIFO
        for row in others:
            env.sources[row].pause = True
        self.load_lane(lane)
        await wait_lane_full(env, full_row)

        # Reset the links in a row, noting whether the lane is refused at each reset
        # A lane whose packet was cut gets a new long share, so that a word waits on
        # it at every later reset.
        refused = []
        closed = []
        opened = []

        async def watch_lane():
            while True:
                await RisingEdge(env.dut.link_clk)
                if lane_ready(env, full_row):
                    opened.append(env.cycle)

        watcher = cocotb.start_soon(watch_lane())
        for index in range(count):
            refused.append(int(not lane_ready(env, full_row)))
            cut = await pulse_link_reset(env, env.rng.choice(SYNC_HOLD))
            closed += [packet.ident for packet in cut]
            if index + 1 < count and not env.inflight[full_row]:
                self.load_lane(lane)
            await env.cycles(spacing)

        watcher.cancel()
        held = (f"lane tready high in {len(opened)} link cycles before the release" if opened
                else "lane tready low from the fill to the release")

        # Release the other lanes and wait for every lane to take words again
        for row in others:
            env.sources[row].pause = False
        try:
            await env.wait_ready()
        except WatchdogError as error:
            env.error(f"full lane resets: {error}")
        ready_at = env.cycle

        # Send clean packets through the gang both ways, then compare the counters
        for out in self.outputs:
            env.offer(good_packet(env, self.gang, out))
        for src in self.ports[:2]:
            env.offer(good_packet(env, src, self.gang))
        await env.drain(limit=4000)

        case = (f"lane {lane} full, {count} resets {spacing} link cycles apart, lane refused "
                f"at each reset {refused}, {held}, gang packets closed {closed}, every "
                f"tready high at link cycle {ready_at}")
        self.cases.append(case)
        env.log.info("full lane resets: %s", case)
        if len(env.errors) > errors:
            env.log.error("full lane resets: %s: ports, traffic or counters after the last "
                          "reset do not match, first %s", case, env.errors[errors:errors + 3])
            return False
        return True


@cocotb.test()
async def test_link_resets_full_lane(dut):
    env = await ganged_env(dut, 3204, ONE_GANG, credit_delay=8, cycle_limit=200000)
    if not plain_ports(env):
        env.error(f"full lane resets: {describe(env)} has no port to send to")
        env.finish()
        return
    resets = FullLaneResets(env)
    env.log.info("full lane resets: %s, one lane fills its FIFO while the others are held "
                 "back, then %s link resets held %s link cycles land %s link cycles apart",
                 describe(env), RESET_COUNTS, SYNC_HOLD, RESET_SPACINGS)

    # Fill each lane in turn and reset it 3 to 6 times at each spacing
    cases = [(lane, count, spacing) for lane in range(LANES) for count in RESET_COUNTS
             for spacing in RESET_SPACINGS]
    passing = True
    for lane, count, spacing in cases:
        passing = await resets.run(lane, count, spacing)
        if not passing:
            break

    # Check clean packets on every pair
    if passing:
        for src in endpoints(env):
            for out in endpoints(env):
                env.offer(good_packet(env, src, out))
        await env.drain(limit=8000)
    resets.watch.stop()
    env.log.info("full lane resets: %d of %d runs, %s", len(resets.cases), len(cases),
                 "all matched the model" if passing else "stopped at the first mismatch")
    env.finish()


# Link reset shorter than its synchronizer

@cocotb.test(expect_fail=True)
async def test_link_reset_short_pulse(dut):
    env = await ganged_env(dut, 3205, ONE_GANG, credit_delay=8, cycle_limit=100000)
    gang = gang_leaders(env)[0]
    ports = plain_ports(env)
    if not ports:
        env.error(f"short reset: {describe(env)} has no port to send to")
        env.finish()
        return
    pulses = knob("MCQ_SHORT_RESETS", 8)
    watch = ReleaseWatch(env)
    env.log.info("short reset: %s, link reset released 0 to 1 link cycles after the first "
                 "link edge that samples it, with a packet offered on every input during it, "
                 "%d times", describe(env), pulses)

    # Offer a packet on every input while the reset is asserted, so words wait at its release
    inputs = [gang] + ports
    for index in range(pulses):
        def offer_all():
            for position, src in enumerate(inputs):
                out = inputs[(position + 1 + index) % len(inputs)]
                env.offer(good_packet(env, src, out))

        errors = len(env.errors)
        await pulse_link_reset(env, index % 2, during=offer_all, short=True)
        try:
            await env.wait_ready()
        except WatchdogError as error:
            env.error(f"short reset: {error}")

        # Drain and compare, stopping once a packet is missing
        drained = await env.drain(limit=4000)
        env.log.info("short reset %d held %d link cycles: tready high right after a release at "
                     "link cycles %s", index, index % 2, watch.early)
        if len(env.errors) > errors:
            env.log.error("short reset %d: %s", index, env.errors[errors:errors + 3])
        if not drained:
            break
    watch.stop()
    env.finish()


# Link reset with lane 0 two packets ahead of lane 1

# Lane skews in link cycles, lane 1 two to four behind lane 0
AHEAD_SKEWS = ([0, 2, 0, 0], [0, 3, 1, 0], [0, 4, 0, 2], [1, 3, 0, 1], [0, 4, 4, 4],
               [1, 4, 0, 3])

# Link cycles from handing the packets to the lanes to the fall of the reset pin
AHEAD_LEADS = range(1, 7)

# Shortest link reset, in cycles of the link clock, the slower of the two
RESET_MIN_CYCLES = 8


def idents(packets):
    return [packet.ident for packet in packets]


def send_gang_now(env, gang, packets):
    """Hand picked gang packets to the lanes back to back, each lane after its skew.

    The feeder waits for every lane to start a packet before it sends the next,
    so it cannot put two packets on lane 0 ahead of lane 1.
    """
    rows = range(gang.port, gang.port + LANES)
    skews = gang.lane_skews(env.skew_rng)
    for packet in packets:
        packet.sent_cycle = env.cycle
        packet.lanes_open = LANES
        env.scoreboard.expect(packet)
        for row, (data, user), skew in zip(rows, split_packet(packet), skews):
            env.inflight[row].append(packet)
            frame = AxiStreamFrame(tdata=list(data), tuser=list(user))
            if skew:
                env.delayed.append((env.cycle + skew, row, frame))
            else:
                env.sources[row].send_nowait(frame)


class AheadResets:
    """Link resets that land while lane 0 of the gang runs ahead of lane 1."""

    def __init__(self, env):
        self.env = env
        self.gang = gang_leaders(env)[0]
        self.rows = range(self.gang, self.gang + LANES)
        self.ports = plain_ports(env)
        self.outputs = [self.gang] + self.ports
        self.watch = ReleaseWatch(env)
        self.reached = {}
        self.cases = 0

    def queue_packets(self):
        """Offer h and h2 of one beat and a third packet, and take them from the gang adapter."""
        # Import here, because that module imports this one at its top
        from test_gang_cases import one_beat

        env = self.env
        adapter = env.sender(self.gang)
        packets = []
        for index in range(3):
            out = self.outputs[(self.cases + index) % len(self.outputs)]
            if index < 2:
                packet = one_beat(env, self.gang, 1 << out)
            else:
                packet = env.new_packet(self.gang, 1 << out, 0,
                                        length_of_beats(env.rng, env.rng.randrange(1, 4)))
            env.offer(packet)
            if adapter.pick(env.cycle) is not packet:
                env.error(f"lane ahead: gang adapter did not release packet {packet.ident}")
            packets.append(packet)
        return packets

    async def run(self, skew, lead):
        from test_gang_cases import lane_words

        env = self.env
        dut = env.dut
        errors = len(env.errors)
        env.set_lane_skew(self.gang // LANES, skew)

        # Clear the link loss cause and note the gang's count
        await env.write_reg(regs.REG_INT_STATUS, regs.INT_LINK_LOSS)
        loss_address = env.stats_address(self.gang, "IN_LINK_LOSS")
        loss_before = await env.read_reg(loss_address)

        # Send the packets and drop the reset pin the lead later
        env.feeding = False
        packets = self.queue_packets()
        send_gang_now(env, env.gang_adapters[self.gang // LANES], packets)
        await env.cycles(lead)
        await Timer(env.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
        fall = get_sim_time("ps")
        await env.assert_resets(dut.link_rst_n)

        # Note each lane's words once the ports are quiet, then restart the links
        await wait_ports_quiet(env)
        taken = [[lane_words(env, row, packet) for row in self.rows] for packet in packets]
        cut = cut_inputs(env)
        cut_port_outputs(env)

        # Hold the reset for the minimum width and up to 24 link cycles more
        width = (RESET_MIN_CYCLES + env.rng.randrange(25)) * LINK_PERIOD_PS
        while get_sim_time("ps") - fall < width:
            await RisingEdge(dut.link_clk)
        env.eg_in_packet = [False] * env.num_ports
        env.in_reset = False
        dut.link_rst_n.value = 1
        held = get_sim_time("ps") - fall
        env.feeding = True
        try:
            await env.wait_ready()
        except WatchdogError as error:
            env.error(f"lane ahead: {error}")

        # Sort the packets by the link reset row of the lane events
        # A lane's word is in once lane_words gives None (the whole lane packet) or a count.
        def accepted(words):
            return words is None or words > 0

        whole = [packet for packet, words in zip(packets, taken)
                 if all(lane is None for lane in words)]
        opened = [packet for packet, words in zip(packets, taken)
                  if accepted(words[0]) and packet not in whole]
        resent = [packet for packet in packets if packet not in whole + opened]
        closed = [packet for packet in cut if packet.src == self.gang]
        if sorted(idents(closed)) != sorted(idents(opened)):
            env.error(f"lane ahead: model closes packets {idents(closed)}, the header rule "
                      f"closes {idents(opened)}")
        target = (taken[0][0] is None and taken[1][0] is None
                  and taken[0][1] == 0 and taken[1][1] == 0)
        behind = skew[1] - skew[0]
        if target:
            self.reached[behind] = self.reached.get(behind, 0) + 1

        # Send the next packets through the gang both ways, then compare words and counters
        for out in self.outputs:
            env.offer(good_packet(env, self.gang, out))
        env.offer(good_packet(env, self.ports[self.cases % len(self.ports)], self.gang))
        await env.drain(limit=4000)
        loss = await env.read_reg(loss_address) - loss_before
        if loss != len(opened):
            env.error(f"lane ahead: IN_LINK_LOSS of gang {self.gang} rose by {loss}, expected "
                      f"{len(opened)} for packets {idents(opened)}")
        for packet in opened:
            if packet.delivered:
                env.error(f"lane ahead: packet {packet.ident} closed by the reset was delivered "
                          f"at {sorted(packet.delivered)}")

        self.cases += 1
        case = (f"lanes skewed {skew}, pin fell {lead:+d} link cycles from the send, held "
                f"{held / 1000:.2f} ns, lane words of packets {idents(packets)} taken {taken}, "
                f"closed {idents(opened)}, sent again {idents(resent)}, whole {idents(whole)}"
                + (", lane 0 had h and h2 and lane 1 neither" if target else ""))
        env.log.info("lane ahead: %s", case)
        if len(env.errors) > errors:
            env.log.error("lane ahead: %s: does not match the model, first %s", case,
                          env.errors[errors:errors + 3])
            return False
        return True


@cocotb.test()
async def test_link_reset_lane_ahead(dut):
    env = await ganged_env(dut, 3206, ONE_GANG, credit_delay=8, cycle_limit=150000)
    if not plain_ports(env):
        env.error(f"lane ahead: {describe(env)} has no port to send to")
        env.finish()
        return
    resets = AheadResets(env)
    env.log.info("lane ahead: %s, two one-beat packets and a third sent back to back with "
                 "lanes skewed %s, the link reset pin falling %s link cycles from the send and "
                 "held at least %d link cycles", describe(env), AHEAD_SKEWS, list(AHEAD_LEADS),
                 RESET_MIN_CYCLES)

    # Sweep the reset over the send for every skew
    passing = True
    for skew in AHEAD_SKEWS:
        for lead in AHEAD_LEADS:
            passing = await resets.run(skew, lead)
            if not passing:
                break
        if not passing:
            break
    env.set_lane_skew(resets.gang // LANES, [0] * LANES)
    resets.watch.stop()

    # Require the case for lane 1 two, three and four link cycles behind
    behind = sorted({skew[1] - skew[0] for skew in AHEAD_SKEWS})
    missed = [lag for lag in behind if not resets.reached.get(lag)]
    env.log.info("lane ahead: %d resets, lane 0 had h and h2 and lane 1 neither in %s by "
                 "link cycles behind", resets.cases, resets.reached)
    if passing and missed:
        env.error(f"lane ahead: no reset found lane 0 with both packets and lane 1 with "
                  f"neither while lane 1 ran {missed} link cycles behind")

    # Check clean packets on every pair
    if passing:
        for src in endpoints(env):
            for out in endpoints(env):
                env.offer(good_packet(env, src, out))
        await env.drain(limit=8000)
    env.finish()
