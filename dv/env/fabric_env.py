"""Top-level testbench environment: clocks, resets, streams, adapters and scoreboard."""

import logging
import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Lock, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from adapter import Adapter, decode_credit
from drain import set_row_modes
from mcq_defs import D, MODE_ONE, XP_DEPTH
from mcq_regs import regs
from model import (DELIVER, DROP_PROTOCOL, FabricModel, OutputQueuedReference, build_packet,
                   class_count, ident_of)
from scoreboard import Scoreboard
from stats_model import SETTLE, StatsModel

CORE_PERIOD_PS = 2222
LINK_PERIOD_PS = 2560
COUNTER_BITS = (1 << D["STAT_W"]) - 1

# Run seed that leaves every test on its own fixed seed
DEFAULT_RUN_SEED = 1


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
        self.egress_ready = egress_ready
        self.credit_ready = credit_ready
        self.cycle = 0
        self.cycle_limit = cycle_limit
        self.errors = []
        self.next_ident = 1
        self.generators = [None] * self.num_ports
        self.next_arrival = [None] * self.num_ports
        self.feeding = True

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
        self.credit_held = {}

        # Statistics and interrupt model
        self.stats = StatsModel(self.num_ports)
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
    async def start(self):
        dut = self.dut
        dut.core_rst_n.value = 0
        dut.link_rst_n.value = 0
        for port in range(self.num_ports):
            getattr(dut, f"s_axis_p{port}_tuser").value = 0
        Clock(dut.core_clk, CORE_PERIOD_PS, unit="ps").start()
        await Timer(self.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
        Clock(dut.link_clk, LINK_PERIOD_PS, unit="ps").start()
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

    # Randomize tready of every egress and credit sink
    async def _backpressure(self):
        edge = RisingEdge(self.dut.link_clk)
        rng = random.Random(self.seed + 1)
        while True:
            await edge
            if self.egress_ready < 1.0:
                for sink in self.sinks:
                    sink.pause = rng.random() >= self.egress_ready
            if self.credit_ready < 1.0:
                for sink in self.credit_sinks:
                    sink.pause = rng.random() >= self.credit_ready

    # Traffic
    def new_packet(self, src, mask, cls, length, **kwargs):
        packet = build_packet(self.rng, self.next_ident, src, mask, cls, length, **kwargs)
        self.next_ident += 1
        return packet

    def offer(self, packet):
        """Hand a packet to its adapter; the ideal reference sees the same arrival."""
        if self.model.predict(packet) == DELIVER:
            self.reference.arrive(packet, self.num_ports)
        self.adapters[packet.src].enqueue(packet)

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
        if not self.feeding:
            return
        for port, adapter in enumerate(self.adapters):
            if adapter.blocked or not adapter.order:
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
            if (last >> port) & 1:
                self.in_packet[port] = False
                self.in_words[port] = 0
                if packet is not None:
                    packet.in_cycle = self.cycle
                    self.inflight[port].popleft()
            elif packet is not None and packet.gap_after == self.in_words[port]:
                self.sources[port].pause = True
                self.unpause_at[port] = self.cycle + packet.gap_cycles

    def _monitor_egress(self):
        dut = self.dut
        valid = int(dut.m_axis_tvalid.value)
        if not valid and not any(self.eg_in_packet):
            return
        ready = int(dut.m_axis_tready.value)
        last = int(dut.m_axis_tlast.value)
        moved = valid & ready
        if self.in_reset:
            moved = 0
        for port in range(self.num_ports):
            if self.in_reset:
                break
            if self.eg_in_packet[port] and not (valid >> port) & 1:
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

    def _collect_egress(self):
        for port, sink in enumerate(self.sinks):
            while not sink.empty():
                self.scoreboard.egress(port, sink.recv_nowait(compact=False), self.cycle)

    # Wait for every offered packet to leave and every credit to come home
    def quiet(self):
        if any(generator is not None for generator in self.generators):
            return False
        if any(adapter.pending() for adapter in self.adapters):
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
        self.errors.extend(self.scoreboard.errors)
        board = self.scoreboard
        ignored = sum(adapter.words_ignored for adapter in self.adapters)
        self.log.info("packets sent %d, delivered %d copies, dropped %s, credit words %d "
                      "(%d ignored), link cycles %d",
                      board.sent, board.delivered, dict(board.dropped),
                      sum(self.credit_words), ignored, self.cycle)
        for text in self.errors[:20]:
            self.log.error("%s", text)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # Registers
    async def read_reg(self, address):
        async with self.apb_lock:
            data = await self.apb.read(address)
        return int.from_bytes(data, "little")

    async def write_reg(self, address, value):
        async with self.apb_lock:
            await self.apb.write(address, value)
        self.stats.register_write(address, value, self.cycle)


def settle_count(rng, count):
    return [rng.random() for _ in range(count)]


__all__ = ["FabricEnv", "WatchdogError", "knob", "D", "DROP_PROTOCOL", "Counter", "decode_credit"]
