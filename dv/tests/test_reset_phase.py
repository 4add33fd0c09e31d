"""Resets at random phases of the link clock."""

from collections import Counter, namedtuple

import cocotb
from cocotb.triggers import RisingEdge

from adapter import decode_credit
from fabric_env import RESET_EDGES, FabricEnv, knob
from mcq_defs import WORD_MASK, WORD_W
from model import DELIVER, ident_of
from test_resets import FirstWords, bit, flush_links, restart_adapters, restart_links, start_traffic


PULSES = 12
RULE_PULSES = 4

Sample = namedtuple("Sample", "link_rst core_rst s_ready s_valid s_last s_data m_valid m_ready "
                              "m_last m_user m_data c_valid c_ready")


def ones(value):
    return bin(value).count("1")


def word_of(vector, port):
    return (vector >> (port * WORD_W)) & WORD_MASK


class PortTrace:
    """The reset pins and the three streams as every link edge samples them."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.link_clk)
            self.samples.append(Sample(
                int(dut.link_rst_n.value), int(dut.core_rst_n.value),
                int(dut.s_axis_tready.value), int(dut.s_axis_tvalid.value),
                int(dut.s_axis_tlast.value), int(dut.s_axis_tdata.value),
                int(dut.m_axis_tvalid.value), int(dut.m_axis_tready.value),
                int(dut.m_axis_tlast.value), int(dut.m_axis_tuser.value),
                int(dut.m_axis_tdata.value),
                int(dut.m_credit_tvalid.value), int(dut.m_credit_tready.value)))

    def stop(self):
        self.task.cancel()


class PortRule:
    """The port rule of a reset pin, checked on a trace at every pulse of that pin.

    The first three link edges that sample the pin low must see the ports as
    the running logic drives them. From the fourth up to the first edge that
    samples the pin high, s_axis_tready, m_axis_tvalid and m_credit_tvalid
    must be low, except for the filler word of a core reset alone.
    """

    def __init__(self, env, pin, core, label):
        self.env = env
        self.pin = pin
        self.core = core
        self.label = label
        self.pulses = 0
        self.moved = Counter()
        self.fillers = 0
        self.ingress_closed = []
        self.egress_closed = []
        self.egress_cut = []

    def check(self, samples, power_up=False):
        env = self.env
        count = env.num_ports
        every = (1 << count) - 1
        ingress_open = [False] * count
        ingress_ident = [None] * count
        egress_open = [False] * count
        egress_ident = [None] * count
        low = 0
        for sample in samples:
            before = low
            low = low + 1 if getattr(sample, self.pin) == 0 else 0
            if low == 1:
                self.pulses += 1
            running = 1 <= low <= RESET_EDGES
            quiet = low > RESET_EDGES or (low == 0 and before > RESET_EDGES)
            unknown = running and power_up and self.pulses == 1
            where = f"{self.label} pulse {self.pulses}"

            # Check the running ports on the sampling edges
            if running and not unknown:
                if sample.s_ready != every:
                    env.error(f"{where}: s_axis_tready {sample.s_ready:#x} on sampling edge "
                              f"{low}, expected every port ready until the reset takes effect")
                if sample.c_valid != every:
                    env.error(f"{where}: m_credit_tvalid {sample.c_valid:#x} on sampling edge "
                              f"{low}, expected a word on every port until the reset takes effect")
                gaps = [port for port in range(count)
                        if egress_open[port] and not bit(sample.m_valid, port)]
                if gaps:
                    env.error(f"{where}: m_axis_tvalid low inside a packet on ports {gaps} on "
                              f"sampling edge {low}")
                if low > 1:
                    self.moved["ingress"] += ones(sample.s_valid & sample.s_ready)
                    self.moved["egress"] += ones(sample.m_valid & sample.m_ready)
                    self.moved["credit"] += ones(sample.c_valid & sample.c_ready)

            # Close the framing where the reset takes effect
            if low == RESET_EDGES + 1:
                ingress_open = [False] * count
                if not self.core:
                    self.egress_cut += [(port, egress_ident[port]) for port in range(count)
                                        if egress_open[port]]
                    egress_open = [False] * count

            # Check the quiet ports up to the edge after the release
            if quiet:
                edge = f"sampling edge {low}" if low else "the first edge after the release"
                if sample.s_ready:
                    env.error(f"{where}: s_axis_tready {sample.s_ready:#x} on {edge}")
                if sample.c_valid:
                    env.error(f"{where}: m_credit_tvalid {sample.c_valid:#x} on {edge}")
                for port in range(count):
                    if bit(sample.m_valid, port) and not self._filler(sample, port, egress_open):
                        env.error(f"{where}: m_axis_tvalid high on port {port} on {edge}")
            if unknown:
                continue

            # Follow the framing of every port
            moved_in = sample.s_valid & sample.s_ready
            moved_out = sample.m_valid & sample.m_ready
            for port in range(count):
                if bit(moved_in, port):
                    if not ingress_open[port]:
                        ingress_ident[port] = ident_of(word_of(sample.s_data, port))
                    ingress_open[port] = not bit(sample.s_last, port)
                    if running and not ingress_open[port]:
                        self.ingress_closed.append((port, ingress_ident[port]))
                if bit(moved_out, port):
                    if quiet:
                        self.fillers += 1
                    elif not egress_open[port]:
                        egress_ident[port] = ident_of(word_of(sample.m_data, port))
                    egress_open[port] = not bit(sample.m_last, port)
                    if running and not egress_open[port]:
                        self.egress_closed.append((port, egress_ident[port]))

    # A core reset alone ends an open egress packet with one filler word
    def _filler(self, sample, port, egress_open):
        return (self.core and egress_open[port] and word_of(sample.m_data, port) == 0
                and bit(sample.m_last, port) and bit(sample.m_user, port))

    def verify(self, pulses, power_up=False):
        """Check the packets that the edges before each reset finished or cut."""
        env = self.env
        board = env.scoreboard
        if self.pulses != pulses:
            env.error(f"{self.label}: {self.pulses} pulses in the trace, expected {pulses}")
        for port, ident in self.egress_closed:
            packet = board.packets.get(ident)
            if packet is None or port not in packet.delivered or port in board.cut.get(ident, ()):
                env.error(f"{self.label}: packet {ident}, whose last word left port {port} before "
                          f"the reset took effect, was not delivered whole there")
        for port, ident in self.egress_cut:
            if port not in board.cut.get(ident, ()):
                env.error(f"{self.label}: packet {ident}, open on port {port} when the link reset "
                          f"took effect, was not cut there")
        if not self.core:
            for port, ident in self.ingress_closed:
                packet = board.packets.get(ident)
                if packet is None or packet.src != port:
                    env.error(f"{self.label}: input {port} finished unknown packet {ident}")
                    continue
                if packet.outcome != DELIVER:
                    continue
                reached = set(packet.delivered) | board.cut.get(ident, set())
                if reached != set(packet.outputs(env.num_ports)) or packet.poisoned:
                    env.error(f"{self.label}: packet {ident}, whose last word entered input {port} "
                              f"before the reset took effect, reached outputs "
                              f"{sorted(packet.delivered)} (poisoned {sorted(packet.poisoned)})")
        env.log.info("%s: %d pulses, words moved on the second and third sampling edges: %d "
                     "ingress, %d egress, %d credit", self.label, self.pulses,
                     self.moved["ingress"], self.moved["egress"], self.moved["credit"])
        env.log.info("%s: before the resets took effect %d packets finished entering, %d "
                     "finished leaving and %d were cut at egress, %d filler words left while the "
                     "pin was low", self.label, len(self.ingress_closed), len(self.egress_closed),
                     len(self.egress_cut), self.fillers)
        if not power_up:
            idle = [stream for stream in ("ingress", "egress", "credit") if not self.moved[stream]]
            if idle:
                env.error(f"{self.label}: no {' or '.join(idle)} word moved on the second or third "
                          f"sampling edge of any pulse")


async def first_credit_words(env, limit=600):
    """The first word that each credit port offers after a reset, and whether it moved."""
    dut = env.dut
    seen = {}
    for _ in range(limit):
        await RisingEdge(dut.link_clk)
        valid = int(dut.m_credit_tvalid.value)
        ready = int(dut.m_credit_tready.value)
        for port in range(env.num_ports):
            if port not in seen and bit(valid, port):
                word = int(getattr(dut, f"m_credit_p{port}_tdata").value)
                seen[port] = (word, bit(ready, port))
        if len(seen) == env.num_ports:
            break
    return seen


class Reopening:
    """The first transfer on every port after one reset ends."""

    def __init__(self, env, label):
        self.env = env
        self.label = label
        self.words = FirstWords(env, label)
        self.watch = cocotb.start_soon(self.words.watch())
        self.credit = cocotb.start_soon(first_credit_words(env))

    # Check that each first word offered completes, or a later reset excuses it
    async def check(self):
        env = self.env
        board = env.scoreboard
        ports = range(env.num_ports)
        first = self.words
        await self.watch
        credit = await self.credit
        closed = [port for port in ports
                  if port not in first.ingress or port not in first.egress or port not in credit]
        if closed:
            env.error(f"{self.label}: ports {closed} did not open on every stream after the reset")
        moved = {port: ident for port, ident in first.ingress.items() if ident is not None}
        if not moved:
            env.error(f"{self.label}: no ingress port had a word waiting when tready rose")
        for port, ident in moved.items():
            packet = board.packets.get(ident)
            if packet is None or packet.src != port:
                env.error(f"{self.label}: input {port} took {ident} first, not the first word of "
                          f"its packet")
            elif packet.outcome == DELIVER and ident not in board.before_reset:
                reached = set(packet.delivered) | board.cut.get(ident, set())
                if reached != set(packet.outputs(env.num_ports)):
                    env.error(f"{self.label}: packet {ident} taken in the first ready cycle of "
                              f"input {port} reached outputs {sorted(packet.delivered)} only")
        for port, (ident, ready) in first.egress.items():
            if not ready or ident == 0:
                continue
            packet = board.packets.get(ident)
            if packet is None or not (port in packet.delivered or port in board.cut.get(ident, ())
                                      or ident in board.before_reset):
                env.error(f"{self.label}: word of packet {ident} moved in the first valid cycle of "
                          f"output {port} but the packet was not delivered")
        for port, (word, _) in credit.items():
            fields = decode_credit(word)
            if not env.adapters[port].accepts(fields) or fields["reserved"]:
                env.error(f"{self.label}: first credit word {word:#018x} of port {port} is not one "
                          f"the adapter takes")
        return len(moved)


async def link_pulse(env, hold):
    """Pulse link_rst_n for hold link cycles from a random phase and restart the links."""
    await env.drop_reset_pin("link_rst_n")
    cut_inputs, cut_outputs = restart_links(env)
    env.log.info("link reset: in effect at link cycle %d, inputs %s and outputs %s cut",
                 env.cycle, cut_inputs, sorted(cut_outputs))
    await env.cycles(hold - RESET_EDGES)
    await env.between_link_edges()
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    env.dut.link_rst_n.value = 1
    return Reopening(env, f"link reset at link cycle {env.cycle}")


async def core_pulse(env, hold):
    """Pulse core_rst_n for hold link cycles from a random phase, flushing the adapters."""
    await env.drop_reset_pin("core_rst_n")
    env.feeding = False
    flush_links(env)
    env.log.info("core reset: in effect at link cycle %d", env.cycle)
    await env.cycles(hold - RESET_EDGES)
    restart_adapters(env)
    await env.between_link_edges()
    env.dut.core_rst_n.value = 1
    return Reopening(env, f"core reset at link cycle {env.cycle}")


# Pulse one pin under full load on every input, then drain and check everything
async def pulse_under_load(env, pulse, label, pulses, length, gap):
    trace = PortTrace(env)
    start_traffic(env, length, load=1.0)
    reopenings = []
    for index in range(pulses):
        await env.cycles(env.rng.randrange(*gap))
        hold = env.rng.randint(9, 30)
        env.log.info("%s %d of %d: pin low for about %d link cycles from link cycle %d", label,
                     index + 1, pulses, hold, env.cycle)
        reopenings.append(await pulse(env, hold))
    await env.drain(limit=30000)
    trace.stop()
    taken = 0
    for reopening in reopenings:
        taken += await reopening.check()
    board = env.scoreboard
    env.log.info("%s: %d words taken in the first ready cycle after the resets, %d packets lost, "
                 "%d cut by a filler word, %d delivered late", label, taken, board.lost_to_reset,
                 board.cut_by_reset, board.late)
    return trace


# Pulse one pin under load, then check the port rule at every pulse of the trace
async def check_pulses(env, pulse, pin, label, pulses, length, gap):
    trace = await pulse_under_load(env, pulse, label, pulses, length, gap)
    rule = PortRule(env, pin, core=pin == "core_rst", label=label)
    rule.check(trace.samples)
    rule.verify(pulses)


# Run first, so the model starts from its random initial state at time zero
@cocotb.test()
async def test_power_up_reset(dut):
    env = FabricEnv(dut, seed=7104, credit_delay=8, cycle_limit=20000)
    env.log.info("power-up: both reset pins low from time zero")

    # Hold the egress sinks off while the outputs are unknown
    for sink in env.sinks:
        sink.pause = True
        sink.bus.tready.value = 0
    trace = PortTrace(env)

    async def open_sinks():
        for _ in range(RESET_EDGES + 1):
            await RisingEdge(dut.link_clk)
        for sink in env.sinks:
            sink.pause = False

    # Start the clocks and check the ports up to the release
    cocotb.start_soon(open_sinks())
    await env.start(link_start_high=False)
    rule = PortRule(env, "link_rst", core=False, label="power-up")
    rule.check(trace.samples, power_up=True)
    held = [sample for sample in trace.samples if sample.link_rst == 0]
    if any(sample.core_rst for sample in held):
        env.error("power-up: core_rst_n was high while link_rst_n was low")
    env.log.info("power-up: %d link edges sampled the pins low, the ports quiet from edge %d",
                 len(held), RESET_EDGES + 1)
    if len(held) <= RESET_EDGES:
        env.error(f"power-up: only {len(held)} link edges sampled the pins low")

    # Run traffic after the release
    trace.stop()
    start_traffic(env, 400)
    await env.drain(limit=10000)
    rule.verify(1, power_up=True)
    env.finish()


@cocotb.test()
async def test_link_reset_phases(dut):
    env = FabricEnv(dut, seed=7101, credit_delay=8, egress_ready=0.9, credit_ready=0.9,
                    cycle_limit=60000)
    await env.start()
    pulses = knob("MCQ_RESET_PULSES", PULSES)

    # Pulse the link reset under load with backpressure, then check the trace
    await check_pulses(env, link_pulse, "link_rst", "link reset", pulses, pulses * 200 + 600,
                       gap=(80, 240))
    env.log.info("link reset: %d packets cut at egress", env.scoreboard.lost_to_reset)
    env.finish()


@cocotb.test()
async def test_core_reset_phases(dut):
    env = FabricEnv(dut, seed=7102, credit_delay=8, egress_ready=0.9, credit_ready=0.9,
                    cycle_limit=60000)
    await env.start()
    pulses = knob("MCQ_RESET_PULSES", PULSES)

    # Pulse the core reset under load with backpressure, then check the trace
    await check_pulses(env, core_pulse, "core_rst", "core reset", pulses, pulses * 200 + 600,
                       gap=(80, 240))
    env.finish()


@cocotb.test()
async def test_link_reset_port_rule(dut):
    env = FabricEnv(dut, seed=7103, credit_delay=8, cycle_limit=40000)
    await env.start()

    # Pulse the link reset with every port ready, then check the trace
    await check_pulses(env, link_pulse, "link_rst", "link reset rule", RULE_PULSES, 1600,
                       gap=(150, 300))
    env.finish()


@cocotb.test()
async def test_core_reset_port_rule(dut):
    env = FabricEnv(dut, seed=7105, credit_delay=8, cycle_limit=40000)
    await env.start()

    # Pulse the core reset with every port ready, then check the trace
    await check_pulses(env, core_pulse, "core_rst", "core reset rule", RULE_PULSES, 1600,
                       gap=(150, 300))
    env.finish()
