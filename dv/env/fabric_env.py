"""Top-level testbench environment: clocks, resets, streams, adapters and scoreboard."""

import logging
import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from adapter import Adapter, GangAdapter, SetTracker, decode_credit
from drain import set_row_modes
from gang import (LANES, REG_GANG, REG_GANG_STATUS, STATUS_ACTIVE_MASK, STATUS_PENDING_SHIFT,
                  GangEgress, RowShadows, self_check, split_packet)
from marking import COL_MARK_WRITABLE
from mcq_defs import D, MODE_ONE, XP_DEPTH
from mcq_regs import regs
from model import (DELIVER, DROP_PROTOCOL, FabricModel, OutputQueuedReference, build_packet,
                   class_count, ident_of)
from scoreboard import DELIVERED, Scoreboard
from stats_model import SETTLE, StatsModel

CORE_PERIOD_PS = 2222
LINK_PERIOD_PS = 2560
COUNTER_BITS = (1 << D["STAT_W"]) - 1

# Link edges that sample a reset pin low before its reset takes effect
RESET_EDGES = 3

# Residence enable in STAMP_CTRL, from the software header once it names it
STAMP_RESIDENCE = (regs.STAMP_RESIDENCE if "STAMP_RESIDENCE" in regs
                   else 1 << D["STAMP_RESIDENCE"])

# Run seed that leaves every test on its own fixed seed
DEFAULT_RUN_SEED = 1

# Link cycles that every port is left after a packet before a gang commit
CHECK_SETTLE = 32
GANG_POLL_CYCLES = 8
GLOBAL_PENDING_GANG = 1 << 1


class WatchdogError(Exception):
    pass


def knob(name, default):
    """Integer test setting from the environment, so make can shorten long runs."""
    return int(os.environ.get(name, default))


class FabricEnv:

    def __init__(self, dut, seed, mode=MODE_ONE, region_sizes=None, credit_delay=0,
                 egress_ready=1.0, credit_ready=1.0, cycle_limit=20000, out_enable=None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.env")
        self.num_ports = int(os.environ.get("MCQ_NUM_PORTS", "32"))
        # Fold any other run seed into the test's own, so make seeds varies the traffic.
        # The run seed is read from the environment, because cocotb derives a
        # different seed for each test from it.
        run_seed = int(os.environ.get("COCOTB_RANDOM_SEED", DEFAULT_RUN_SEED))
        if run_seed != DEFAULT_RUN_SEED:
            seed = seed * 1000003 + run_seed
            self.log.info("run seed %d gives test seed %d", run_seed, seed)
        self.rng = random.Random(seed)
        self.seed = seed
        self.mode = mode
        if region_sizes is None:
            region_sizes = [XP_DEPTH // class_count(mode)] * class_count(mode)
        self.region_sizes = region_sizes
        self.model = FabricModel(self.num_ports, mode=mode, out_enable=out_enable)
        self.scoreboard = Scoreboard(self.num_ports, self.model)
        self.reference = OutputQueuedReference(self.num_ports)
        self.adapters = [Adapter(port, self.num_ports, self.model, region_sizes, credit_delay)
                         for port in range(self.num_ports)]

        # Gangs, with the lane count check allowed two sideband sweeps and the FIFO
        self_check()
        self.gangs = set()
        self.gang_target = 0
        self.gang_adapters = {}
        self.gang_egress = {}
        self.gang_skews = {}
        self.held_rows = set()
        self.delayed = deque()
        self.skew_rng = random.Random(seed + 2)
        self.tracker = SetTracker(self.model, 4 * (self.num_ports // LANES) + 64)
        for adapter in self.adapters:
            adapter.tracker = self.tracker
        self.egress_ready = egress_ready
        self.credit_ready = credit_ready
        self.cycle = 0
        self.cycle_limit = cycle_limit
        self.errors = []
        self.next_ident = 1
        self.generators = [None] * self.num_ports
        self.next_arrival = [None] * self.num_ports
        self.feeding = True
        self.plane = 0

        # Link monitors
        self.in_packet = [False] * self.num_ports
        self.in_words = [0] * self.num_ports
        self.inflight = [deque() for _ in range(self.num_ports)]
        self.unpause_at = [None] * self.num_ports
        self.eg_in_packet = [False] * self.num_ports
        self.eg_ident = [None] * self.num_ports
        self.eg_words = [0] * self.num_ports
        self.window = None
        self.window_words = [0] * self.num_ports
        self.window_skip = None
        self.trace_egress = set()
        self.egress_cycles = {}
        self.credit_tap = None
        self.credit_words = [0] * self.num_ports
        self.egress_gaps = 0
        self.credit_open = True
        self.in_reset = True
        self.outputs_known = False
        self.credit_held = {}
        self.residence = None

        # Statistics and interrupt model
        self.stats = StatsModel(self.num_ports)
        self.stats.marking_possible = self.model.marking_possible
        self.row_shadows = RowShadows(self.num_ports)
        self.col_mark_shadows = [regs.COL_MARK_RESET] * self.num_ports
        self.stats_seen = {}
        self.stats_failed = set()
        self.stats_checked_at = None
        self.stats_checks = 0
        self.stats_every_port = False
        self.core_rst_seen = 1

        # Hold both resets before the drivers start, so a stream left running by
        # an earlier test in the same simulation is not stalled outside reset
        dut.core_rst_n.value = 0
        dut.link_rst_n.value = 0
        self._build_streams()

    # Create the stream drivers and the APB master
    def _build_streams(self):
        dut = self.dut
        for name in ("cocotb.mcq_tb", "cocotb.apb_host"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.sources = []
        self.sinks = []
        self.credit_sinks = []
        for port in range(self.num_ports):
            self.sources.append(AxiStreamSource(
                AxiStreamBus.from_prefix(dut, f"s_axis_p{port}"), dut.link_clk, byte_lanes=1))
            self.sinks.append(AxiStreamSink(
                AxiStreamBus.from_prefix(dut, f"m_axis_p{port}"), dut.link_clk, byte_lanes=1))
            self.credit_sinks.append(AxiStreamSink(
                AxiStreamBus.from_prefix(dut, f"m_credit_p{port}"), dut.link_clk, byte_lanes=1))
        # Start every sink ready, so nothing is stalled when the reset arrives
        for sink in self.sinks + self.credit_sinks:
            sink.bus.tready.value = 1
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.core_clk)

        # Serialize register accesses from concurrent tasks. The APB master hands
        # read data back through one shared queue, and a reader drops the entries
        # of other readers while it looks for its own, which leaves them waiting
        # forever without simulated time moving on.
        self.apb_lock = Lock()

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # Start both clocks with a random phase between them
    # A link clock that starts low gives a first rising edge that every reader
    # sees, whatever value the clock input had at time zero.
    async def start(self, link_start_high=True):
        dut = self.dut
        dut.core_rst_n.value = 0
        dut.link_rst_n.value = 0
        for port in range(self.num_ports):
            getattr(dut, f"s_axis_p{port}_tuser").value = 0
        Clock(dut.core_clk, CORE_PERIOD_PS, unit="ps").start()
        await Timer(self.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
        Clock(dut.link_clk, LINK_PERIOD_PS, unit="ps").start(start_high=link_start_high)
        cocotb.start_soon(self._link_loop())
        if self.egress_ready < 1.0 or self.credit_ready < 1.0:
            cocotb.start_soon(self._backpressure())
        await self.reset()

        # Rows leave reset in one class, so any other setting takes a drain
        if self.mode != MODE_ONE or self.region_sizes != [XP_DEPTH]:
            await set_row_modes(self, range(self.num_ports), self.mode, self.region_sizes)

    # Apply both resets, release them, and wait for every ingress port to open
    async def reset(self, cycles=16):
        dut = self.dut
        self.credit_open = False
        dut.core_rst_n.value = 0
        dut.link_rst_n.value = 0
        await self.cycles(cycles)
        if not self.outputs_known:
            drop_power_up_words(self.sinks + self.credit_sinks)
            self.outputs_known = True
        dut.core_rst_n.value = 1
        dut.link_rst_n.value = 1
        await self.wait_ready()

        # Drop sideband words sent before the counts restarted at zero
        for sink in self.credit_sinks:
            while not sink.empty():
                sink.recv_nowait()
        self.credit_open = True
        self.credit_held = {}
        self.eg_in_packet = [False] * self.num_ports
        self.in_reset = False

    async def drop_reset_pin(self, pin):
        """Drive a reset pin low between link edges and return once its reset is in effect.

        Call it at a link edge. The ports run on until the third link edge that
        samples the pin low, so the monitors count the words moved until then as
        moved before the reset. Returns the time of the fall in ps.
        """
        await self.between_link_edges()
        fall = get_sim_time("ps")
        await self.assert_resets(getattr(self.dut, pin))

        # Score the frames that ended on the third edge before the caller flushes the links
        self._collect_egress()
        return fall

    async def between_link_edges(self):
        """Wait a random time from a link edge that ends on neither edge of the link clock."""
        offset = self.rng.randrange(1, LINK_PERIOD_PS)
        if offset == LINK_PERIOD_PS // 2:
            offset += 1
        await Timer(offset, unit="ps")

    async def wait_ready(self, limit=500):
        everyone = (1 << self.num_ports) - 1
        start = self.cycle
        while int(self.dut.s_axis_tready.value) != everyone:
            if self.cycle - start > limit:
                raise WatchdogError(f"ingress tready not high on every port {limit} link cycles "
                                    f"after reset (seen {int(self.dut.s_axis_tready.value):#x})")
            await RisingEdge(self.dut.link_clk)
        self.log.info("reset done at link cycle %d", self.cycle)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.link_clk)

    async def assert_resets(self, *pins, within=None):
        """Drive reset pins low and return in the link cycle in which the resets take effect.

        Every port runs as before until the third link edge that samples a pin
        low, so the monitors take the words that move up to it. A core reset
        closes the sideband at the fall. With `within`,
        return after that many sampling edges if it comes first, for a pulse
        that ends before its reset takes effect. Returns the sampling edges.
        """
        # Ignore the sideband from the fall of core_rst_n, because the words
        # that leave before the reset takes effect carry the old counts
        if any(pin is self.dut.core_rst_n for pin in pins):
            self.credit_open = False
        fall = get_sim_time("ps")
        for pin in pins:
            pin.value = 0

        # Count the link edges after the fall
        sampled = 0
        limit = RESET_EDGES if within is None else min(within, RESET_EDGES)
        while sampled < limit:
            await RisingEdge(self.dut.link_clk)
            if get_sim_time("ps") > fall:
                sampled += 1

        # Let the monitors take the last edge, then expect the next one to move nothing
        await FallingEdge(self.dut.link_clk)
        self.in_reset = True
        if sampled == RESET_EDGES:
            cocotb.start_soon(self._expect_ports_stopped())
        return sampled

    async def _expect_ports_stopped(self):
        dut = self.dut
        await RisingEdge(dut.link_clk)
        ready = int(dut.s_axis_tready.value)
        valid = int(dut.m_axis_tvalid.value)
        credit = int(dut.m_credit_tvalid.value)
        if ready or valid or credit:
            self.error(f"reset in effect at link cycle {self.cycle}: s_axis_tready {ready:#x}, "
                       f"m_axis_tvalid {valid:#x}, m_credit_tvalid {credit:#x}, expected 0")

    # Randomize tready of every egress and credit sink
    async def _backpressure(self):
        edge = RisingEdge(self.dut.link_clk)
        rng = random.Random(self.seed + 1)
        while True:
            await edge
            # Draw once for the four lanes of a gang, so their tready stay equal
            if self.egress_ready < 1.0:
                draws = {}
                for port, sink in enumerate(self.sinks):
                    key = port // LANES if self.is_ganged(port) else -1 - port
                    if key not in draws:
                        draws[key] = rng.random() >= self.egress_ready
                    sink.pause = draws[key]
            if self.credit_ready < 1.0:
                for sink in self.credit_sinks:
                    sink.pause = rng.random() >= self.credit_ready

    # Traffic
    def new_packet(self, src, mask, cls, length, **kwargs):
        kwargs.setdefault("plane", self.plane)
        packet = build_packet(self.rng, self.next_ident, src, mask, cls, length, **kwargs)
        self.next_ident += 1
        return packet

    def offer(self, packet):
        """Hand a packet to its adapter; the ideal reference sees the same arrival."""
        if self.is_ganged(packet.src) and packet.src % LANES:
            raise ValueError(f"packet {packet.ident} sent from port {packet.src}, a member "
                             f"lane of gang {self.leader_of(packet.src)}")
        if self.model.predict(packet) == DELIVER:
            self.reference.arrive(packet, self.num_ports, self.model.output_slots)
        self.sender(packet.src).enqueue(packet)

    def sender(self, port):
        """The adapter that sends for a port: its gang's adapter while it is ganged."""
        gang = self.gang_adapters.get(port // LANES)
        return gang if gang is not None else self.adapters[port]

    def attach(self, port, generator):
        self.generators[port] = generator
        self.next_arrival[port] = next(generator, None)

    def _arrivals(self):
        for port, generator in enumerate(self.generators):
            if generator is None:
                continue
            packet = self.next_arrival[port]
            while packet is not None and packet.arrival <= self.cycle:
                self.offer(packet)
                packet = next(generator, None)
            self.next_arrival[port] = packet
            if packet is None:
                self.generators[port] = None

    def _feed(self):
        self._send_delayed()
        if not self.feeding:
            return
        self._feed_gangs()
        for port, adapter in enumerate(self.adapters):
            if adapter.blocked or not adapter.order or port in self.held_rows:
                continue
            source = self.sources[port]
            if source.count():
                continue
            packet = adapter.pick(self.cycle)
            if packet is None:
                continue
            packet.sent_cycle = self.cycle
            self.scoreboard.expect(packet)
            self.inflight[port].append(packet)
            source.send_nowait(AxiStreamFrame(tdata=list(packet.words), tuser=list(packet.tuser)))

    # Send a gang packet as four lane packets, each lane after its own skew
    def _feed_gangs(self):
        for group, gang in self.gang_adapters.items():
            rows = range(LANES * group, LANES * group + LANES)
            if gang.blocked or not gang.order or gang.port in self.held_rows:
                continue
            if any(self.sources[row].count() for row in rows):
                continue
            if any(row in rows for _, row, _ in self.delayed):
                continue
            packet = gang.pick(self.cycle)
            if packet is None:
                continue
            packet.sent_cycle = self.cycle
            packet.lanes_open = LANES
            self.scoreboard.expect(packet)
            skews = gang.lane_skews(self.skew_rng)
            for row, (data, user), skew in zip(rows, split_packet(packet), skews):
                self.inflight[row].append(packet)
                frame = AxiStreamFrame(tdata=list(data), tuser=list(user))
                if skew:
                    self.delayed.append((self.cycle + skew, row, frame))
                else:
                    self.sources[row].send_nowait(frame)

    def _send_delayed(self):
        if not self.delayed:
            return
        waiting = deque()
        for due, row, frame in self.delayed:
            if due <= self.cycle:
                self.sources[row].send_nowait(frame)
            else:
                waiting.append((due, row, frame))
        self.delayed = waiting

    # Per-cycle work on the link clock
    async def _link_loop(self):
        edge = RisingEdge(self.dut.link_clk)
        while True:
            await edge
            self.cycle += 1
            if self.cycle > self.cycle_limit:
                raise WatchdogError(f"watchdog expired at link cycle {self.cycle}")
            self._monitor_core_reset()
            self._monitor_ingress()
            self._monitor_egress()
            self._monitor_credit_hold()
            self._collect_credits()
            self._collect_egress()
            self._arrivals()
            self._feed()

    # A core reset clears every counter and cause, at its start and again at its release
    def _monitor_core_reset(self):
        level = int(self.dut.core_rst_n.value)
        if level != self.core_rst_seen:
            self.stats.core_reset(self.cycle)
            self.model.marking_reset(self.cycle)
            self.col_mark_shadows = [regs.COL_MARK_RESET] * self.num_ports
            self.core_rst_seen = level

    def _monitor_ingress(self):
        dut = self.dut
        for port, when in enumerate(self.unpause_at):
            if when is not None and self.cycle >= when:
                self.sources[port].pause = False
                self.unpause_at[port] = None
        accepted = int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
        if not accepted:
            return
        last = int(dut.s_axis_tlast.value)
        for port in range(self.num_ports):
            if not (accepted >> port) & 1:
                continue
            self.in_words[port] += 1
            self.in_packet[port] = True
            packet = self.inflight[port][0] if self.inflight[port] else None
            if self.residence is not None and self.in_words[port] == 1 and packet is not None:
                self.residence.first_word_in(port, packet)
            if (last >> port) & 1:
                self.in_packet[port] = False
                self.in_words[port] = 0
                if packet is not None:
                    self.inflight[port].popleft()
                    packet.lanes_open -= 1
                    if packet.lanes_open <= 0:
                        packet.in_cycle = self.cycle
                continue
            if packet is None:
                continue
            if packet.src_gang:
                gap = packet.lane_gaps.get(port % LANES)
            else:
                gap = (packet.gap_after, packet.gap_cycles)
            if gap is not None and gap[0] == self.in_words[port]:
                self.sources[port].pause = True
                self.unpause_at[port] = self.cycle + gap[1]

    def _monitor_egress(self):
        dut = self.dut
        valid = int(dut.m_axis_tvalid.value)
        if not valid and not any(self.eg_in_packet):
            return
        ready = int(dut.m_axis_tready.value)
        last = int(dut.m_axis_tlast.value)
        # Count the words that move after a reset pin falls, because the
        # ports run until the reset takes effect
        moved = valid & ready
        for port in range(self.num_ports):
            if self.eg_in_packet[port] and not (valid >> port) & 1 and not self.in_reset:
                self.egress_gaps += 1
                self.error(f"egress port {port}: tvalid low inside a packet")
            if (moved >> port) & 1:
                if not self.eg_in_packet[port]:
                    word = int(getattr(dut, f"m_axis_p{port}_tdata").value)
                    self.eg_ident[port] = ident_of(word)
                self.eg_in_packet[port] = not (last >> port) & 1
                self.eg_words[port] += 1
                if (self.window and self.window[0] <= self.cycle < self.window[1]
                        and not self._skipped(self.eg_ident[port])):
                    self.window_words[port] += 1
                if port in self.trace_egress:
                    self.egress_cycles.setdefault(port, []).append(self.cycle)

    def _skipped(self, ident):
        if self.window_skip is None:
            return False
        packet = self.scoreboard.packets.get(ident)
        return packet is not None and packet.src in self.window_skip

    def _monitor_credit_hold(self):
        """A stalled sideband word must stay valid and unchanged until it moves."""
        dut = self.dut
        valid = int(dut.m_credit_tvalid.value)
        stalled = valid & ~int(dut.m_credit_tready.value)
        if not stalled and not self.credit_held:
            return
        held = {}
        for port in range(self.num_ports):
            was = self.credit_held.get(port)
            if not (stalled >> port) & 1 and was is None:
                continue
            word = int(getattr(dut, f"m_credit_p{port}_tdata").value)
            if was is not None and not self.in_reset:
                if not (valid >> port) & 1:
                    self.error(f"credit port {port}: tvalid dropped while a word was stalled")
                elif word != was:
                    self.error(f"credit port {port}: stalled word {was:#018x} changed to {word:#018x}")
            if (stalled >> port) & 1:
                held[port] = word
        self.credit_held = held

    def _collect_credits(self):
        for port, sink in enumerate(self.credit_sinks):
            adapter = self.adapters[port]
            while not sink.empty():
                word = sink.recv_nowait().tdata[0]
                self.credit_words[port] += 1
                if not self.credit_open:
                    continue
                if self.credit_tap is not None:
                    word = self.credit_tap(port, word, self.cycle)
                    if word is None:
                        continue
                adapter.receive_credit(word, self.cycle)
            if adapter.delay_line:
                adapter.tick(self.cycle)
        for gang in self.gang_adapters.values():
            gang.refresh()

    def _collect_egress(self):
        if not self.outputs_known:
            return
        for port, sink in enumerate(self.sinks):
            monitor = self.gang_egress.get(port // LANES)
            while not sink.empty():
                frame = sink.recv_nowait(compact=False)
                if monitor is not None:
                    monitor.receive(port % LANES, frame, self.cycle)
                else:
                    self.scoreboard.egress(port, frame, self.cycle)

    # Wait for every offered packet to leave and every credit to come home
    def quiet(self):
        if any(generator is not None for generator in self.generators):
            return False
        if any(adapter.pending() for adapter in self.adapters):
            return False
        if any(gang.pending() for gang in self.gang_adapters.values()) or self.delayed:
            return False
        if any(self.inflight[port] or not self.sources[port].idle() for port in range(self.num_ports)):
            return False
        return self.scoreboard.outstanding() == 0

    async def drain(self, limit=6000, statistics=True):
        start = self.cycle
        while not self.quiet():
            if self.cycle - start > limit:
                self.error(f"traffic not drained after {limit} link cycles: "
                           f"{self.scoreboard.outstanding()} packets outstanding, "
                           f"{sum(a.pending() for a in self.adapters)} queued in adapters")
                return False
            await RisingEdge(self.dut.link_clk)
        while not all(adapter.settled() for adapter in self.adapters):
            if self.cycle - start > limit:
                for adapter in self.adapters:
                    for line in adapter.shortfall()[:4]:
                        self.error(f"adapter {adapter.port}: free space not returned, {line}")
                return False
            await RisingEdge(self.dut.link_clk)
        self.log.info("drained at link cycle %d", self.cycle)
        if statistics:
            await self.check_statistics()
        return True

    # Compare the counters and causes with the model while the switch is idle
    async def check_statistics(self):
        await self.cycles(SETTLE)
        ports = self.num_ports
        packets = list(self.scoreboard.packets.values())
        values, causes = self.stats.expected(packets, self.scoreboard.cut, self.cycle)

        # Read what changed, what failed before, the switch-wide counters and whole ports
        # At 32 ports one port is read whole in turn, because a full read of every
        # port takes thousands of core cycles. Counters that the model expects to be
        # zero on the other ports are then covered by the switch-wide counters.
        wanted = {address for address, value in values.items()
                  if (value.low, value.high) != self.stats_seen.get(address)}
        wanted |= self.stats_failed
        wanted |= {regs.REG_ECC_CORR, regs.REG_ECC_UNCORR, regs.REG_CREDIT_VIOL,
                   regs.REG_PROTO_ERRORS}
        if self.stats_every_port or ports <= knob("MCQ_STATS_FULL_PORTS", 4):
            whole = list(range(ports))
        else:
            whole = [(self.seed + self.stats_checks) % ports]
        for port in whole:
            wanted.update(self.stats.all_addresses(port, D["CLASSES"]))
        high_words = {self.stats_address(port, f"{side}_BYTES_LO", cls):
                      self.stats_address(port, f"{side}_BYTES_HI", cls)
                      for port in whole for cls in range(D["CLASSES"]) for side in ("IN", "OUT")}
        residence = {}
        for port in range(ports):
            bounds = self.stats.residence_bounds(packets, port)
            if bounds is not None and (bounds[1] > 0 or port in whole):
                residence[port] = bounds

        # Read them in one pass
        start = self.cycle
        failed = set()
        for address in sorted(wanted):
            seen = await self.read_reg(address)
            value = values.get(address)
            low, high = (value.low, value.high) if value else (0, 0)
            if value is not None and not value.holds(seen, COUNTER_BITS):
                failed.add(address)
            elif value is None and seen:
                failed.add(address)
            if address in failed:
                self.error(f"statistics: register {address:#06x} reads {seen}, expected "
                           + (f"{low}" if low == high else f"{low} to {high}"))
            if address in high_words:
                upper = await self.read_reg(high_words[address])
                if upper != (high >> 32) and low == high:
                    self.error(f"statistics: register {high_words[address]:#06x} reads {upper}, "
                               f"expected {high >> 32}")
        for port, (lower, upper) in residence.items():
            read_at = self.cycle
            seen = await self.read_reg(self.stats_address(port, "MAX_RES"))
            self.stats.res_read_at[port] = read_at
            if not lower <= seen <= upper:
                self.error(f"statistics: MAX_RES of output {port} reads {seen}, expected "
                           f"{lower} to {upper} core cycles")

        # Check the causes and irq
        status = await self.read_reg(regs.REG_INT_STATUS)
        enable = await self.read_reg(regs.REG_INT_ENABLE)
        for bit, want in causes.items():
            if want is not None and ((status >> bit) & 1) != want:
                self.error(f"interrupt cause {bit} is {(status >> bit) & 1}, expected {want}")
        for _ in range(4):
            await RisingEdge(self.dut.core_clk)
        irq = int(self.dut.irq.value)
        if irq != bool(status & enable):
            self.error(f"irq {irq} with INT_STATUS {status:#04x} and INT_ENABLE {enable:#04x}")

        self.stats_seen = {address: (value.low, value.high) for address, value in values.items()}
        self.stats_failed = failed
        self.stats_checked_at = self.scoreboard.sent
        self.stats_checks += 1
        free = sum(1 for want in causes.values() if want is None)
        if len(whole) == ports:
            self.log.info("statistics: every counter of all %d ports read, %d wrong", ports,
                          len(failed))
        self.log.info("statistics: %d counters and %d residence times read in %d link cycles, "
                      "%d wrong, INT_STATUS %#04x with %d cause(s) left free by timing",
                      len(wanted), len(residence), self.cycle - start, len(failed), status, free)

    def stats_address(self, port, name, cls=None):
        offset = regs[f"REG_STAT_{name}_OFFSET"]
        if cls is None:
            return regs.REG_STAT(port, offset)
        return regs.REG_STAT_CLASS(port, cls, offset)

    def finish(self):
        """Close the scoreboard, print the summary and fail on any error."""
        self.scoreboard.finish()
        if self.stats_checked_at != self.scoreboard.sent:
            self.error("statistics and interrupt causes were not compared after the last packet")
        for adapter in self.adapters:
            self.errors.extend(adapter.errors)
        self.errors.extend(self.tracker.errors)
        for key, counts in self.tracker.open_sets().items():
            self.error(f"set {key}: lanes saw {counts} departures more than the slowest lane")
        self.errors.extend(self.scoreboard.errors)
        if self.tracker.checked:
            self.log.info("gang sets: %d departures seen on all four lanes, widest spread %d "
                          "link cycles", self.tracker.checked, self.tracker.worst)
        board = self.scoreboard
        ignored = sum(adapter.words_ignored for adapter in self.adapters)
        self.log.info("packets sent %d, delivered %d copies, dropped %s, credit words %d "
                      "(%d ignored), link cycles %d",
                      board.sent, board.delivered, dict(board.dropped),
                      sum(self.credit_words), ignored, self.cycle)
        for text in self.errors[:20]:
            self.log.error("%s", text)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # Gangs
    def is_ganged(self, port):
        return port // LANES in self.gangs

    def leader_of(self, port):
        return LANES * (port // LANES)

    def set_lane_skew(self, group, skews):
        """Lane delays in link cycles (0 to 4), or "random" for a new draw per packet."""
        self.gang_skews[group] = skews
        gang = self.gang_adapters.get(group)
        if gang is not None:
            self._apply_skew(gang)

    def _apply_skew(self, gang):
        skews = self.gang_skews.get(gang.group, [0] * LANES)
        gang.random_skew = skews == "random"
        if not gang.random_skew:
            if len(skews) != LANES or not all(0 <= skew <= 4 for skew in skews):
                raise ValueError(f"lane skews {skews} are not four values of 0 to 4")
            gang.skew = list(skews)

    def _changed_groups(self, groups):
        return {group for group in range(self.num_ports // LANES)
                if bool((groups >> group) & 1) != (group in self.gangs)}

    async def _settle_links(self, limit):
        """Stop sending and wait until every packet on a link has passed the header check."""
        self.feeding = False
        start = self.cycle
        while self.delayed or any(self.inflight):
            if self.cycle - start > limit:
                raise WatchdogError(f"links not idle within {limit} link cycles before a gang "
                                    f"commit")
            await RisingEdge(self.dut.link_clk)
        await self.cycles(CHECK_SETTLE)

    async def commit_gangs(self, groups, limit=2000):
        """Write GANG and GLOBAL_COMMIT, leaving every changed group pending in the model."""
        await self._settle_links(limit)
        changed = self._changed_groups(groups)
        self.log.info("gangs: commit %#x at link cycle %d, groups %s change", groups, self.cycle,
                      sorted(changed))
        await self.write_reg(REG_GANG, groups)
        await self.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        self.gang_target = groups
        self.model.pending = changed
        self.feeding = True

    async def wait_gangs(self, limit=20000):
        """Poll GANG_STATUS until the last commit has switched, then follow it."""
        start = self.cycle
        while True:
            status = await self.read_reg(REG_GANG_STATUS)
            active = status & STATUS_ACTIVE_MASK
            pending = (status >> STATUS_PENDING_SHIFT) & STATUS_ACTIVE_MASK
            if active == self.gang_target and not pending:
                break
            if self.cycle - start > limit:
                raise WatchdogError(f"GANG_STATUS reads {status:#06x} {limit} link cycles after "
                                    f"the commit of {self.gang_target:#x}")
            await self.cycles(GANG_POLL_CYCLES)
        waited = self.cycle - start
        if await self.read_reg(regs.REG_GLOBAL_PENDING) & GLOBAL_PENDING_GANG:
            self.error("GLOBAL_PENDING shows a gang change after GANG_STATUS shows none")
        await self._follow_gangs(self.gang_target)
        self.log.info("gangs: %s ganged at link cycle %d, %d link cycles after polling began",
                      sorted(self.gangs), self.cycle, waited)
        return waited

    async def set_gangs(self, groups, limit=20000):
        """Gang the groups of the bit mask and unmake the others, with their traffic held.

        The rows of every changing group stop sending, and packets whose mask names a
        changing group wait in their adapters, until the switch has happened.
        """
        changed = self._changed_groups(groups)
        rows = {LANES * group + lane for group in changed for lane in range(LANES)}
        bits = self.model.group_bits(changed)
        self.model.held_mask = bits
        self.held_rows = rows
        start = self.cycle
        while not self._rows_quiet(rows):
            if self.cycle - start > limit:
                raise WatchdogError(f"rows {sorted(rows)} not quiet within {limit} link cycles "
                                    f"before the gang commit")
            await RisingEdge(self.dut.link_clk)

        # Disable the group's ports, switch, then enable the gang or the four ports
        await self.write_enables(self.model.in_enable & ~bits, self.model.out_enable & ~bits)
        await self.commit_gangs(groups)
        waited = await self.wait_gangs(limit)
        enabled = sum(1 << (LANES * group) if group in self.gangs else 0xF << (LANES * group)
                      for group in changed)
        await self.write_enables(self.model.in_enable | enabled, self.model.out_enable | enabled)
        self.model.held_mask = 0
        self.held_rows = set()
        for adapter in self.adapters + list(self.gang_adapters.values()):
            adapter.blocked = False
        return waited

    async def write_enables(self, inputs, outputs):
        """Write IN_ENABLE and OUT_ENABLE and let the model follow them."""
        await self.write_reg(regs.REG_IN_ENABLE, inputs)
        self.model.in_enable = inputs
        await self.write_reg(regs.REG_OUT_ENABLE, outputs)
        self.model.out_enable = outputs

    def _rows_quiet(self, rows):
        """The rows have nothing in flight, their counts are home and their columns are empty."""
        for row in rows:
            sender = self.sender(row)
            if self.inflight[row] or not self.sources[row].idle() or not sender.settled():
                return False
        if any(row in rows for _, row, _ in self.delayed):
            return False
        for (_, port, _), flow in self.scoreboard.flows.items():
            if port in rows and any(self.scoreboard.outcome_at(packet, port) in DELIVERED
                                    for packet in flow):
                return False

        # Wait for every count of the group's columns too, so none lands after the switch
        for adapter in self.adapters:
            if any(adapter.sizes[column][cls] for column in rows
                   for cls in range(adapter.classes)):
                return False
        return not any(self.gang_egress[group].pending() for group in self.gang_egress
                       if LANES * group in rows)

    # Swap port adapters and gang adapters after a switch
    async def _follow_gangs(self, groups):
        target = {group for group in range(self.num_ports // LANES) if (groups >> group) & 1}
        epochs = await self.read_reg(regs.REG_ROW_EPOCH)
        if self.tracker.open_sets():
            self.error(f"gang switch with sets still open: {self.tracker.open_sets()}")
        for group in sorted(target - self.gangs):
            self._form_gang(group, (epochs >> (LANES * group)) & 1)
        for group in sorted(self.gangs - target):
            self._dissolve_gang(group, epochs)
        self.gangs = target
        self.model.gangs = set(target)
        self.model.pending = set()
        self.tracker.clear()

    def _form_gang(self, group, epoch):
        rows = range(LANES * group, LANES * group + LANES)
        leader = self.adapters[LANES * group]
        for row in rows:
            lane = self.adapters[row]
            if row != leader.port and lane.pending():
                self.error(f"port {row}: {lane.pending()} packets queued at a member lane "
                           f"of gang {leader.port}")
            lane.own_setting = (lane.mode, list(lane.region_sizes))
            lane.reconfigure(leader.mode, leader.region_sizes, epoch)
        gang = GangAdapter(group, [self.adapters[row] for row in rows], self.model)
        gang.voqs, gang.order = leader.voqs, leader.order
        leader.voqs, leader.order = {}, deque()
        self._apply_skew(gang)
        self.gang_adapters[group] = gang
        self.gang_egress[group] = GangEgress(self, group, LINK_PERIOD_PS)

    def _dissolve_gang(self, group, epochs):
        """Give every lane its own row's settings after a split.

        The leader keeps the settings the gang ran with. A member takes a
        commit held since it was ganged, or else the settings it had before.
        """
        gang = self.gang_adapters.pop(group)
        monitor = self.gang_egress.pop(group)
        if monitor.pending():
            self.error(f"output gang {gang.port}: lane frames left unpaired when the gang ended")
        leader = self.adapters[gang.port]
        leader.voqs, leader.order = gang.voqs, gang.order
        for lane in gang.lanes:
            mode, regions = lane.mode, lane.region_sizes
            if lane.port != gang.port:
                mode, regions = lane.own_setting or (mode, regions)
                applied = self.row_shadows.take(lane.port)
                if applied is not None:
                    mode, regions = applied
                    self.model.set_row_mode(lane.port, mode)
                    self.log.info("gangs: split applies the commit of row %d, mode %d regions "
                                  "%s", lane.port, mode, regions)
            lane.own_setting = None
            lane.reconfigure(mode, regions, (epochs >> lane.port) & 1)
            lane.stopped = False

    def is_member(self, row):
        return self.is_ganged(row) and row % LANES != 0

    def gang_core_reset(self):
        """Follow a core reset, which leaves every group as ports with the enables at reset."""
        for group in list(self.gang_adapters):
            gang = self.gang_adapters.pop(group)
            self.gang_egress.pop(group).core_reset()
            leader = self.adapters[gang.port]
            leader.voqs, leader.order = gang.voqs, gang.order
            for lane in gang.lanes:
                lane.stopped = False
        self.gangs = set()
        self.gang_target = 0
        self.row_shadows.reset()
        self.model.in_enable = (1 << self.num_ports) - 1
        self.model.out_enable = (1 << self.num_ports) - 1
        self.model.gangs = set()
        self.model.pending = set()
        self.model.held_mask = 0
        self.held_rows = set()
        self.delayed = deque()
        self.tracker.clear()

    # Plane setting
    async def commit_plane(self, plane_id, check, stamp_source):
        """Write PLANE_ID and STAMP_CTRL and commit them, and return the commit write in ps.

        The model follows at once, so a test that sends during the commit must
        open a window in the model first.
        """
        value = (plane_id << regs.PLANE_ID_SHIFT) & regs.PLANE_ID_MASK
        value |= regs.PLANE_CHECK if check else 0
        await self.write_reg(regs.REG_PLANE_ID, value)
        await self.write_reg(regs.REG_STAMP_CTRL, self.stamp_value(stamp_source,
                                                                  self.model.stamp_residence))
        start = get_sim_time("ps")
        await self.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        end = get_sim_time("ps")
        self.model.set_plane(plane_id, check, stamp_source)
        self.log.info("plane: PLANE_ID %#05x and STAMP_CTRL %d committed at link cycle %d",
                      value, int(stamp_source), self.cycle)
        return start, end

    @staticmethod
    def stamp_value(source, residence):
        return (regs.STAMP_SOURCE if source else 0) | (STAMP_RESIDENCE if residence else 0)

    async def commit_stamping(self, residence, source=None):
        """Write STAMP_CTRL and commit it, and return the commit write in ps.

        Source stamping keeps its setting unless given. The model follows at
        once, as for commit_plane.
        """
        source = self.model.stamp_source if source is None else source
        await self.write_reg(regs.REG_STAMP_CTRL, self.stamp_value(source, residence))
        start = get_sim_time("ps")
        await self.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        end = get_sim_time("ps")
        self.model.stamp_source = source
        self.model.stamp_residence = residence
        self.log.info("stamping: STAMP_CTRL source %d residence %d committed at link cycle %d",
                      int(source), int(residence), self.cycle)
        return start, end

    # Registers
    async def read_reg(self, address):
        async with self.apb_lock:
            data = await self.apb.read(address)
        return int.from_bytes(data, "little")

    async def write_reg(self, address, value):
        async with self.apb_lock:
            await self.apb.write(address, value)
        self.register_written(address, value, 0xFFFFFFFF)

    def register_written(self, address, value, mask):
        """Pass a write that the switch accepted to the models that follow registers."""
        self.stats.register_write(address, value & mask, self.cycle)
        self.row_shadows.write(address, value, mask, self.is_member)
        self._follow_col_mark(address, value & mask, mask)

    # Apply a column's COL_MARK shadow to the model at its commit
    def _follow_col_mark(self, address, value, mask):
        offset = address - regs.REG_COL_MARK(0)
        if 0 <= offset < self.num_ports * regs.REG_COL_MARK_STRIDE:
            column = offset // regs.REG_COL_MARK_STRIDE
            kept = self.col_mark_shadows[column] & ~mask
            self.col_mark_shadows[column] = (kept | value) & COL_MARK_WRITABLE
        elif address == regs.REG_COL_COMMIT and value & regs.COMMIT_GO:
            column = (value & regs.COMMIT_INDEX_MASK) >> regs.COMMIT_INDEX_SHIFT
            if column < self.num_ports:
                self.model.set_col_mark(column, self.col_mark_shadows[column], self.cycle)


def drop_power_up_words(sinks):
    """Empty sinks that sampled the outputs before a reset took effect.

    The outputs are unknown at power-up until the resets take effect, so a sink
    can hold a frame or a partial frame of random words by then.
    """
    for sink in sinks:
        sink.assert_reset(True)
        sink.clear()
        sink.assert_reset(False)


def settle_count(rng, count):
    return [rng.random() for _ in range(count)]


__all__ = ["FabricEnv", "WatchdogError", "knob", "D", "RESET_EDGES", "DROP_PROTOCOL", "Counter", "decode_credit"]
