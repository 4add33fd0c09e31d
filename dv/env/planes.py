"""Fabric of several planes with spraying adapters and reorder at the destination."""

import logging
import os
import random
from collections import Counter, defaultdict, deque
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from adapter import Adapter, GangAdapter, SetTracker
from crc16 import crc16
from drain import set_row_modes
from fabric_env import (CORE_PERIOD_PS, DEFAULT_RUN_SEED, GANG_POLL_CYCLES, LINK_PERIOD_PS,
                        FabricEnv, WatchdogError, drop_power_up_words, knob)
from gang import (LANES, REG_GANG, REG_GANG_STATUS, STATUS_ACTIVE_MASK, STATUS_PENDING_SHIFT,
                  GangEgress, beats_of, split_packet)
from mcq_defs import D, MODE_ONE, XP_DEPTH
from mcq_regs import regs
from model import (CHECKED_W, CRC_BITS, CRC_LSB, DELIVER_ERRORED, DROP_DISABLED, DROP_ERROR,
                   DROP_PROTOCOL, PLANE_BITS, PLANE_LSB, SEQ_BITS, SEQ_LSB, SOURCE_BITS,
                   SOURCE_LSB, FabricModel, OutputQueuedReference, build_packet, class_count,
                   ident_of, words_of)
from scoreboard import Scoreboard
from stats_model import REASON_OFFSET, SETTLE, StatsModel, stat_address
from traffic import random_length

PLANES = int(os.environ.get("MCQ_NUM_PLANES", "1"))
SEQ_MOD = SEQ_BITS + 1
HEADER_LOW = (1 << (CRC_LSB + D["HDR_CRC_W"])) - 1
CHECKED_BITS = (1 << CHECKED_W) - 1

# Registers of the plane feature
REG_PLANE_ID = regs.REG_PLANE_ID
PLANE_CHECK = regs.PLANE_CHECK
PLANE_ID_MASK = regs.PLANE_ID_MASK
PLANE_ID_SHIFT = regs.PLANE_ID_SHIFT
REG_STAMP_CTRL = regs.REG_STAMP_CTRL
STAMP_SOURCE = regs.STAMP_SOURCE
IN_PLANE_OFFSET = regs.REG_STAT_IN_PLANE_OFFSET

# Each plane gets its own credit delay and core clock phase, and the last one
# runs its core clock 3% slow, so packets of one flow pass one another
CREDIT_DELAYS = (72, 56, 64, 48)
SLOW_PERMILLE = 30
REORDER_TIMEOUT = knob("MCQ_REORDER_TIMEOUT", 4000)

# Link cycles after a commit write within which a header may see either setting
STAMP_RACE = 8

# Testbench cover events, counted by the coverage report
EVENTS_FILE = "testbench_events.txt"
OUT_OF_ORDER_EVENT = "tb_plane_out_of_order"


def popcount(value):
    return bin(value).count("1")


def stamp_header(packet, plane, seq, field_plane=None):
    """Rewrite bits [79:0] of the first word with the plane and sequence, and a fresh CRC."""
    field_plane = plane if field_plane is None else field_plane
    first = packet.words[0]
    checked = first & CHECKED_BITS
    checked &= ~((PLANE_BITS << PLANE_LSB) | (SEQ_BITS << SEQ_LSB))
    checked |= (field_plane & PLANE_BITS) << PLANE_LSB
    checked |= (seq & SEQ_BITS) << SEQ_LSB
    crc = crc16(checked, CHECKED_W)
    if not packet.crc_ok and not getattr(packet, "header_flip", None):
        crc ^= 1
    word = (first & ~HEADER_LOW) | checked | (crc << CRC_LSB)

    # A bit error on the link lands after the adapter made the CRC
    flip = getattr(packet, "header_flip", None)
    if flip is not None:
        word ^= 1 << flip
    packet.words[0] = word
    packet.plane = plane
    packet.field_plane = field_plane
    packet.seq = seq


class PlaneModel(FabricModel):
    """One plane's switch: the header checks with the plane check added."""

    def __init__(self, num_ports, plane, **kwargs):
        super().__init__(num_ports, **kwargs)
        self.plane = plane
        self.plane_id = 0
        self.plane_check = False
        self.stamp_source = False

    # The header's plane field, which a test may set apart from the plane that carries it
    def wrong_plane(self, packet, plane_id=None, check=None):
        plane_id = self.plane_id if plane_id is None else plane_id
        check = self.plane_check if check is None else check
        return check and getattr(packet, "field_plane", plane_id) != plane_id

    def plane_mismatch(self, packet):
        return self.wrong_plane(packet)

    # An errored packet in a cut-through column under load is delivered errored if its
    # crosspoint pushed it before it closed and is discarded otherwise, so the
    # delivery seen decides
    def outcome_at(self, packet, port):
        if getattr(packet, "cut_either", False) and port in self.thresholds:
            return DELIVER_ERRORED if port in packet.delivered else DROP_ERROR
        return super().outcome_at(packet, port)

    def predict(self, packet):
        outcome = super().predict(packet)
        if outcome == DROP_DISABLED:
            return outcome
        packet.plane_dropped = self.plane_mismatch(packet) and packet.crc_ok
        if self.plane_mismatch(packet):
            return DROP_PROTOCOL
        return outcome


class Plane:
    """One switch of the fabric, shaped like a FabricEnv so its statistics check applies."""

    check_statistics = FabricEnv.check_statistics
    stats_address = FabricEnv.stats_address

    def __init__(self, fabric, index, mode, region_sizes):
        dut = fabric.dut
        self.fabric = fabric
        self.index = index
        self.num_ports = fabric.num_ports
        self.seed = fabric.seed + index
        self.handle = getattr(dut, f"plane{index}")
        self.core_clk = getattr(dut, f"core_clk{index}")
        self.core_rst_n = getattr(dut, f"core_rst_n{index}")
        self.link_rst_n = getattr(dut, f"link_rst_n{index}")
        self.dut = SimpleNamespace(core_clk=self.core_clk, link_clk=dut.link_clk,
                                   irq=getattr(dut, f"irq{index}"))
        self.log = logging.getLogger(f"cocotb.planes.plane{index}")
        logging.getLogger(f"cocotb.plane{index}").setLevel(logging.WARNING)
        self.credit_delay = CREDIT_DELAYS[index]
        self.core_period = CORE_PERIOD_PS
        if index == fabric.planes - 1:
            self.core_period = CORE_PERIOD_PS * (1000 + SLOW_PERMILLE) // 1000
        self.model = PlaneModel(self.num_ports, index, mode=mode)
        self.scoreboard = Scoreboard(self.num_ports, self.model)
        self.stats = StatsModel(self.num_ports)
        self.adapters = [Adapter(port, self.num_ports, self.model, region_sizes, self.credit_delay)
                         for port in range(self.num_ports)]
        self.stats_seen = {}
        self.stats_failed = set()
        self.stats_checked_at = None
        self.stats_checks = 0
        self.stats_every_port = True
        self.inflight = [deque() for _ in range(self.num_ports)]
        self.in_packet = [False] * self.num_ports
        self.in_words = [0] * self.num_ports
        self.unpause_at = [None] * self.num_ports
        self.held = set()
        self.plane_drops = Counter()
        self.stamp_window = None
        self.stamp_seen = {}

        # Gangs, each lane sent after a fixed skew, and the four counts of a set followed
        self.gang_adapters = {}
        self.gang_egress = {}
        self.lane_skews = {}
        self.delayed = deque()
        self.tracker = SetTracker(self.model, 4 * (self.num_ports // LANES) + 64)
        for adapter in self.adapters:
            adapter.tracker = self.tracker

        # Streams, with every sink ready before the reset
        self.sources, self.sinks, self.credit_sinks = [], [], []
        for port in range(self.num_ports):
            self.sources.append(AxiStreamSource(
                AxiStreamBus.from_prefix(self.handle, f"s_axis_p{port}"), dut.link_clk,
                byte_lanes=1))
            self.sinks.append(AxiStreamSink(
                AxiStreamBus.from_prefix(self.handle, f"m_axis_p{port}"), dut.link_clk,
                byte_lanes=1))
            self.credit_sinks.append(AxiStreamSink(
                AxiStreamBus.from_prefix(self.handle, f"m_credit_p{port}"), dut.link_clk,
                byte_lanes=1))
            getattr(self.handle, f"s_axis_p{port}_tuser").value = 0
        for sink in self.sinks + self.credit_sinks:
            sink.bus.tready.value = 1
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, f"s_apb{index}"), self.core_clk)
        self.apb.log.setLevel(logging.WARNING)
        self.apb_lock = Lock()

    @property
    def cycle(self):
        return self.fabric.cycle

    async def cycles(self, count):
        await self.fabric.cycles(count)

    def error(self, text):
        self.fabric.error(f"plane {self.index}: {text}")

    def sender(self, port):
        """The adapter that charges for a port: its gang's adapter while it is ganged."""
        gang = self.gang_adapters.get(port // LANES)
        return self.adapters[port] if gang is None else gang

    def gang_rows(self, port):
        if port // LANES in self.gang_adapters:
            return range(port, port + LANES)
        return range(port, port + 1)

    async def read_reg(self, address):
        async with self.apb_lock:
            data = await self.apb.read(address)
        return int.from_bytes(data, "little")

    async def write_reg(self, address, value):
        async with self.apb_lock:
            await self.apb.write(address, value)
        self.stats.register_write(address, value, self.cycle)

    # Per-cycle work on the link clock
    def monitor_ingress(self):
        self.send_delayed()
        for port, when in enumerate(self.unpause_at):
            if when is not None and self.cycle >= when:
                self.sources[port].pause = False
                self.unpause_at[port] = None
        handle = self.handle
        accepted = int(handle.s_axis_tvalid.value) & int(handle.s_axis_tready.value)
        if not accepted:
            return
        last = int(handle.s_axis_tlast.value)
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
                    self.inflight[port].popleft()
                    packet.in_cycle = self.cycle
                continue
            if packet is not None and packet.gap_after == self.in_words[port]:
                self.sources[port].pause = True
                self.unpause_at[port] = self.cycle + packet.gap_cycles

    def collect_credits(self):
        for port, sink in enumerate(self.credit_sinks):
            adapter = self.adapters[port]
            while not sink.empty():
                word = sink.recv_nowait().tdata[0]
                if self.fabric.credit_open:
                    adapter.receive_credit(word, self.cycle)
            if adapter.delay_line:
                adapter.tick(self.cycle)

    # Pace a gang by lane 0, which has no skew. Each skewed lane follows it a
    # fixed number of link cycles later, so one frame may wait on it.
    def link_idle(self, port):
        return (not self.sources[port].count()
                and all(self.sources[row].count() <= 1 for row in self.gang_rows(port))
                and port not in self.held)

    def send(self, port, packet):
        packet.sent_cycle = self.cycle
        self.scoreboard.expect(packet)
        if port // LANES not in self.gang_adapters:
            self.inflight[port].append(packet)
            self.sources[port].send_nowait(AxiStreamFrame(tdata=list(packet.words),
                                                          tuser=list(packet.tuser)))
            return

        # Send a gang packet as four lane packets, each lane after its own skew
        packet.lanes_open = LANES
        skews = self.lane_skews[port // LANES]
        for row, (data, user), skew in zip(self.gang_rows(port), split_packet(packet), skews):
            self.inflight[row].append(packet)
            frame = AxiStreamFrame(tdata=list(data), tuser=list(user))
            if skew:
                self.delayed.append((self.cycle + skew, row, frame))
            else:
                self.sources[row].send_nowait(frame)

    # A lane's skew is fixed, so its frames leave the delay line in the order sent
    def send_delayed(self):
        if not self.delayed:
            return
        waiting = deque()
        for due, row, frame in self.delayed:
            if due <= self.cycle:
                self.sources[row].send_nowait(frame)
            else:
                waiting.append((due, row, frame))
        self.delayed = waiting

    def quiet(self):
        return (not any(self.inflight) and all(source.idle() for source in self.sources)
                and not self.delayed and self.scoreboard.outstanding() == 0
                and not any(monitor.pending() for monitor in self.gang_egress.values()))

    async def gang(self, group, skews, limit=20000):
        """Gang one idle group by the procedure of the gang commit, with its lanes skewed."""
        bits = 0xF << (LANES * group)
        leader = LANES * group
        inputs = self.model.in_enable & ~bits
        outputs = self.model.out_enable & ~bits
        await self.write_reg(regs.REG_IN_ENABLE, inputs)
        await self.write_reg(regs.REG_OUT_ENABLE, outputs)
        await self.write_reg(REG_GANG, 1 << group)
        await self.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        start = self.cycle
        while True:
            status = await self.read_reg(REG_GANG_STATUS)
            pending = (status >> STATUS_PENDING_SHIFT) & STATUS_ACTIVE_MASK
            if (status & STATUS_ACTIVE_MASK) == 1 << group and not pending:
                break
            if self.cycle - start > limit:
                raise WatchdogError(f"plane {self.index}: GANG_STATUS reads {status:#06x} "
                                    f"{limit} link cycles after the gang commit")
            await self.cycles(GANG_POLL_CYCLES)

        # Reset the lanes with the leader's mode, regions and epoch
        epoch = (await self.read_reg(regs.REG_ROW_EPOCH) >> leader) & 1
        lanes = [self.adapters[row] for row in range(leader, leader + LANES)]
        for lane in lanes:
            lane.reconfigure(lanes[0].mode, lanes[0].region_sizes, epoch)
        self.gang_adapters[group] = GangAdapter(group, lanes, self.model)
        self.lane_skews[group] = list(skews)
        self.model.gangs = set(self.gang_adapters)
        self.tracker.clear()
        monitor = GangEgress(GangDelivery(self.fabric, self), group, LINK_PERIOD_PS)
        self.gang_egress[group] = monitor

        # Enable the gang at its leader's bits
        inputs |= 1 << leader
        outputs |= 1 << leader
        await self.write_reg(regs.REG_IN_ENABLE, inputs)
        await self.write_reg(regs.REG_OUT_ENABLE, outputs)
        self.model.in_enable = inputs
        self.model.out_enable = outputs
        self.log.info("plane %d: group %d ganged %d link cycles after the commit, epoch %d, "
                      "lane skews %s", self.index, group, self.cycle - start, epoch, skews)

    async def commit_stamp(self, value):
        """Write STAMP_CTRL and commit it under traffic, keeping the window of either setting."""
        self.stamp_window = StampWindow(value, get_sim_time("ps"), STAMP_RACE)
        await self.write_reg(REG_STAMP_CTRL, STAMP_SOURCE if value else 0)
        await self.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        self.stamp_window.end_cycle = self.cycle
        self.model.stamp_source = value

    async def commit_plane(self, check):
        """Write PLANE_ID with the check on or off and commit it under traffic."""
        plane_id = (self.index & PLANE_ID_MASK) << PLANE_ID_SHIFT
        await self.write_reg(REG_PLANE_ID, plane_id | (PLANE_CHECK if check else 0))
        await self.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        self.model.plane_check = check

    async def program(self, check=True, stamp=True):
        """PLANE_ID with the check, STAMP_CTRL, then the global commit."""
        plane_id = (self.index & PLANE_ID_MASK) << PLANE_ID_SHIFT
        await self.write_reg(REG_PLANE_ID, plane_id | (PLANE_CHECK if check else 0))
        await self.write_reg(REG_STAMP_CTRL, STAMP_SOURCE if stamp else 0)
        await self.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        self.model.plane_id = self.index
        self.model.plane_check = check
        self.model.stamp_source = stamp


class GangDelivery:
    """Passes each packet that a plane's output gang monitor reassembles to the fabric checks."""

    def __init__(self, fabric, plane):
        self.fabric = fabric
        self.plane = plane
        self.scoreboard = self
        self.packets = plane.scoreboard.packets
        self.before_reset = {}

    def error(self, text):
        self.plane.error(text)

    def egress(self, port, frame, cycle):
        self.fabric.deliver(self.plane, port, frame, cycle)


class StampWindow:
    """Times of a STAMP_CTRL commit, outside which every header has one known setting."""

    def __init__(self, value, start_ps, race_cycles):
        self.value = value
        self.start_ps = start_ps
        self.end_cycle = None
        self.race_cycles = race_cycles
        self.either = 0

    def setting(self, packet, first_ps):
        """The setting a packet was stamped under, or None if it may be either."""
        if first_ps < self.start_ps:
            return not self.value
        if self.end_cycle is not None and packet.sent_cycle > self.end_cycle + self.race_cycles:
            return self.value
        return None


class Sprayer:
    """A port's adapter over every plane: one set of VOQs, credits kept per plane."""

    def __init__(self, port, planes):
        self.port = port
        self.planes = planes
        self.count = len(planes)
        self.voqs = {}
        self.order = deque()
        self.last_plane = self.count - 1
        self.next_seq = Counter()
        self.on_send = None

    def enqueue(self, packet):
        key = (packet.mask, packet.cls)
        if key not in self.voqs:
            self.voqs[key] = deque()
            self.order.append(key)
        self.voqs[key].append(packet)

    def pending(self):
        return sum(len(queue) for queue in self.voqs.values())

    def multicast_plane(self, cls):
        return (self.port + cls) % self.count

    def credit(self, plane, packet):
        adapter = plane.sender(self.port)
        words = plane.model.charge(packet)
        return words, adapter.has_credit(packet, words)

    # Pick a plane that holds credit: the most free space, then round robin
    def choose(self, packet, idle):
        if popcount(packet.mask) > 1:
            plane = self.multicast_plane(packet.cls)
            candidates = [plane] if plane in idle else []
        else:
            candidates = list(idle)
        column = packet.mask.bit_length() - 1
        best = None
        for step in range(1, self.count + 1):
            index = (self.last_plane + step) % self.count
            if index not in candidates:
                continue
            plane = self.planes[index]
            self.label(packet, index)
            words, ok = self.credit(plane, packet)
            if not ok:
                continue
            adapter = plane.adapters[self.port]
            free = adapter.free[column][packet.cls] if words else XP_DEPTH
            if best is None or free > best[0]:
                best = (free, index)
        return None if best is None else best[1]

    def label(self, packet, plane):
        multicast = popcount(packet.mask) > 1
        seq = 0 if multicast else self.next_seq[(packet.mask, packet.cls)]
        stamp_header(packet, plane, seq, getattr(packet, "wrong_plane", None))

    def pick(self, now, idle):
        for _ in range(len(self.order)):
            key = self.order[0]
            self.order.rotate(-1)
            queue = self.voqs[key]
            if not queue or queue[0].arrival > now:
                continue
            packet = queue[0]
            plane = self.choose(packet, idle)
            if plane is None:
                continue
            queue.popleft()
            self.label(packet, plane)
            if popcount(packet.mask) == 1:
                self.next_seq[key] = (self.next_seq[key] + 1) % SEQ_MOD
            if self.on_send is not None:
                self.on_send(packet, plane)
            adapter = self.planes[plane].sender(self.port)
            words = self.planes[plane].model.charge(packet)
            adapter.charge(packet, words)
            self.last_plane = plane
            return packet, plane
        return None


class Stream:
    """Reorder state of one source and class at a destination."""

    def __init__(self):
        self.expected = 0
        self.held = {}


class Reorder:
    """A destination adapter: reorder per source and class by the header's sequence."""

    def __init__(self, fabric, port, timeout):
        self.fabric = fabric
        self.port = port
        self.timeout = timeout
        self.streams = defaultdict(Stream)
        self.waiting = set()
        self.out_of_order = 0
        self.timeouts = 0
        self.holes = 0
        self.skipped = 0
        self.late = 0
        self.longest_wait = 0

    def receive(self, plane, frame, cycle):
        words = list(frame.tdata)
        tuser = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(words)
        header = words[0]
        mask = header & ((1 << D["HDR_MASK_W"]) - 1)
        cls = (header >> D["HDR_CLASS_LSB"]) & ((1 << D["HDR_CLASS_W"]) - 1)
        seq = (header >> SEQ_LSB) & SEQ_BITS
        source = (header >> SOURCE_LSB) & SOURCE_BITS

        # Each destination of a permutation has one source, so it is known unstamped
        if self.fabric.sole_source is not None and source == 0:
            source = self.fabric.sole_source[self.port]
        crc_ok = crc16(header & CHECKED_BITS, CHECKED_W) == (header >> CRC_LSB) & CRC_BITS
        ident = ident_of(header)
        if popcount(mask) > 1:
            self.fabric.multicast_arrived(self.port, plane, ident, bool(tuser[-1]), cycle)
            return

        # An errored packet is skipped at once only if its header CRC checks
        if tuser[-1]:
            if crc_ok:
                self.resolve(source, cls, seq, None, cycle, "skipped")
            return
        self.resolve(source, cls, seq, ident, cycle, None)

    def resolve(self, source, cls, seq, ident, cycle, kind):
        stream = self.streams[(source, cls)]
        ahead = (seq - stream.expected) % SEQ_MOD
        if ahead >= SEQ_MOD // 2 or seq in stream.held:
            self.late += 1
            self.fabric.error(f"output {self.port}: sequence {seq} from input {source} class "
                              f"{cls} arrived after the reorder passed it (expected "
                              f"{stream.expected})")
            return
        if ahead:
            self.out_of_order += 1
        stream.held[seq] = (ident, cycle, kind)
        self.release(source, cls, stream, cycle)

    def release(self, source, cls, stream, cycle):
        while stream.expected in stream.held:
            ident, arrived, kind = stream.held.pop(stream.expected)
            self.longest_wait = max(self.longest_wait, cycle - arrived)
            if kind is not None:
                self.skipped += 1
            self.fabric.released(self.port, source, cls, stream.expected, ident, kind, cycle)
            stream.expected = (stream.expected + 1) % SEQ_MOD
        if stream.held:
            self.waiting.add((source, cls))
        else:
            self.waiting.discard((source, cls))

    # Close the holes below a packet that waited the reorder timeout
    def tick(self, cycle):
        for key in list(self.waiting):
            stream = self.streams[key]
            lowest = min(stream.held, key=lambda seq: (seq - stream.expected) % SEQ_MOD)
            if cycle - stream.held[lowest][1] < self.timeout:
                continue
            self.timeouts += 1
            while stream.expected != lowest:
                self.holes += 1
                self.fabric.released(self.port, key[0], key[1], stream.expected, None, "hole",
                                     cycle)
                stream.expected = (stream.expected + 1) % SEQ_MOD
            self.release(key[0], key[1], stream, cycle)


class PlaneFabric:
    """P switches side by side, one sprayer per port and one reorder per destination."""

    def __init__(self, dut, seed, mode=MODE_ONE, cycle_limit=40000, timeout=REORDER_TIMEOUT):
        self.dut = dut
        self.log = logging.getLogger("cocotb.planes")
        self.num_ports = int(os.environ.get("MCQ_NUM_PORTS", "4"))
        self.planes = PLANES
        run_seed = int(os.environ.get("COCOTB_RANDOM_SEED", DEFAULT_RUN_SEED))
        if run_seed != DEFAULT_RUN_SEED:
            seed = seed * 1000003 + run_seed
            self.log.info("run seed %d gives test seed %d", run_seed, seed)
        self.seed = seed
        self.rng = random.Random(seed)
        self.mode = mode
        self.region_sizes = [XP_DEPTH // class_count(mode)] * class_count(mode)
        self.cycle = 0
        self.cycle_limit = cycle_limit
        self.errors = []
        self.next_ident = 1
        self.credit_open = False
        self.outputs_known = False
        self.feeding = True
        for name in ("cocotb.mcq_planes_tb", "cocotb.apb_host"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.plane = [Plane(self, index, MODE_ONE, [XP_DEPTH]) for index in range(self.planes)]
        self.sprayers = [Sprayer(port, self.plane) for port in range(self.num_ports)]
        self.reorders = [Reorder(self, port, timeout) for port in range(self.num_ports)]
        self.reference = OutputQueuedReference(self.num_ports)
        self.generators = [None] * self.num_ports
        self.next_arrival = [None] * self.num_ports
        self.window = None
        self.window_words = [0] * self.num_ports
        self.sent = {}
        self.flows = defaultdict(dict)
        self.losses = Counter()
        self.multicast_seen = Counter()
        self.released_count = 0
        self.stamp_checked = 0
        self.gang_stamps = 0
        self.sole_source = None
        self.gangs = set()

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.link_clk)

    # Clocks a phase apart, resets, and every plane programmed
    async def start(self, check=True, stamp=True):
        dut = self.dut
        for plane in self.plane:
            plane.core_rst_n.value = 0
            plane.link_rst_n.value = 0
        Clock(dut.link_clk, LINK_PERIOD_PS, unit="ps").start()
        for plane in self.plane:
            await Timer(CORE_PERIOD_PS // self.planes + self.rng.randrange(1, 100), unit="ps")
            Clock(plane.core_clk, plane.core_period, unit="ps").start()
        cocotb.start_soon(self._link_loop())
        await self.cycles(16)
        for plane in self.plane:
            drop_power_up_words(plane.sinks + plane.credit_sinks)
        self.outputs_known = True
        for plane in self.plane:
            plane.core_rst_n.value = 1
            plane.link_rst_n.value = 1
        everyone = (1 << self.num_ports) - 1
        start = self.cycle
        for plane in self.plane:
            while int(plane.handle.s_axis_tready.value) != everyone:
                if self.cycle - start > 500:
                    raise WatchdogError(f"plane {plane.index}: ingress not ready after reset")
                await RisingEdge(dut.link_clk)
        for plane in self.plane:
            for sink in plane.credit_sinks:
                while not sink.empty():
                    sink.recv_nowait()
        self.credit_open = True
        self.log.info("planes: %d planes of %d ports out of reset at link cycle %d, core "
                      "periods %s ps, credit delays %s link cycles", self.planes, self.num_ports,
                      self.cycle, [plane.core_period for plane in self.plane],
                      [plane.credit_delay for plane in self.plane])
        for plane in self.plane:
            await plane.program(check, stamp)
        if self.mode != MODE_ONE:
            for plane in self.plane:
                await set_row_modes(plane, range(self.num_ports), self.mode, self.region_sizes)
        self.log.info("planes: plane check %s, source stamping %s, %d classes",
                      "on" if check else "off", "on" if stamp else "off", class_count(self.mode))

    # Traffic
    def new_packet(self, src, mask, cls, length, **kwargs):
        packet = build_packet(self.rng, self.next_ident, src, mask, cls, length, **kwargs)
        self.next_ident += 1
        return packet

    # Gangs, counted in beats as ports are counted in words
    def is_ganged(self, port):
        return port // LANES in self.gangs

    def endpoints(self):
        """Inputs and outputs as masks name them: the gang leaders and the ports."""
        return [port for port in range(self.num_ports)
                if not self.is_ganged(port) or port % LANES == 0]

    def input_slots(self, src, words):
        return beats_of(words) if self.is_ganged(src) else words

    def output_slots(self, packet, port):
        return self.input_slots(port, packet.declared_words)

    async def gang(self, group):
        """Gang one group on every plane, each plane with its own fixed lane skews of 0 to 4."""
        skews = [[0] + [self.rng.randint(0, 4) for _ in range(LANES - 1)] for _ in self.plane]
        for plane, lanes in zip(self.plane, skews):
            await plane.gang(group, lanes)
        self.gangs.add(group)
        self.log.info("planes: ports %d to %d ganged on every plane, endpoints %s",
                      LANES * group, LANES * group + LANES - 1, self.endpoints())

    def flush(self, ports):
        """Stop the arrivals of the inputs and forget the packets not yet sent."""
        for port in ports:
            self.generators[port] = None
            self.next_arrival[port] = None
            sprayer = self.sprayers[port]
            dropped = sprayer.pending()
            sprayer.voqs = {}
            sprayer.order = deque()
            self.log.info("planes: input %d stopped with %d packets never sent", port, dropped)

    def offer(self, packet):
        if popcount(packet.mask) == 1:
            self.reference.arrive(packet, self.num_ports,
                                  lambda item, port: self.output_slots(item, port) / self.planes)
        self.sprayers[packet.src].enqueue(packet)

    def attach(self, port, generator):
        self.generators[port] = generator
        self.next_arrival[port] = next(generator, None)

    def stream(self, src, destinations, load, start, stop, classes=1, sizes="random",
               multicast=0.0, weights=None):
        """Arrivals at `load` of P times the line rate, in word slots, or beat slots at a gang.

        A share `multicast` of the packets goes to two or three outputs, which
        adds their copies to the load. `weights` gives the share of each
        destination, which is otherwise drawn uniformly.
        """
        time = float(start)
        while True:
            length = random_length(self.rng, sizes)
            arrival = int(time)
            if arrival >= stop:
                return
            if weights is None:
                mask = 1 << self.rng.choice(destinations)
            else:
                mask = 1 << self.rng.choices(destinations, weights)[0]
            if self.rng.random() < multicast:
                outputs = self.rng.sample(self.endpoints(), self.rng.randint(2, 3))
                mask = sum(1 << port for port in outputs)
            packet = self.new_packet(src, mask, self.rng.randrange(classes), length,
                                     arrival=arrival)
            yield packet
            slots = self.input_slots(src, words_of(length)) / self.planes
            time += slots
            if load < 1.0:
                time += self.rng.expovariate(1.0 / (slots * (1.0 / load - 1.0)))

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
        for port, sprayer in enumerate(self.sprayers):
            if not sprayer.order:
                continue
            idle = [plane.index for plane in self.plane if plane.link_idle(port)]
            while idle:
                picked = sprayer.pick(self.cycle, idle)
                if picked is None:
                    break
                packet, index = picked
                self.sent[packet.ident] = packet
                if popcount(packet.mask) == 1:
                    key = (packet.src, packet.mask.bit_length() - 1, packet.cls)
                    self.flows[key][packet.seq] = self.flows[key].get(packet.seq, deque())
                    self.flows[key][packet.seq].append(packet)
                self.plane[index].send(port, packet)
                idle.remove(index)

    async def _link_loop(self):
        edge = RisingEdge(self.dut.link_clk)
        while True:
            await edge
            self.cycle += 1
            if self.cycle > self.cycle_limit:
                raise WatchdogError(f"watchdog expired at link cycle {self.cycle}")
            for plane in self.plane:
                plane.monitor_ingress()
                plane.collect_credits()
                self._collect_egress(plane)
            for reorder in self.reorders:
                if reorder.waiting:
                    reorder.tick(self.cycle)
            self._arrivals()
            self._feed()

    # Pair the lanes of an output gang, and pass every other frame on at once
    def _collect_egress(self, plane):
        if not self.outputs_known:
            return
        for port, sink in enumerate(plane.sinks):
            monitor = plane.gang_egress.get(port // LANES)
            while not sink.empty():
                frame = sink.recv_nowait(compact=False)
                if monitor is not None:
                    monitor.receive(port % LANES, frame, self.cycle)
                else:
                    self.deliver(plane, port, frame, self.cycle)

    # Check the switch fields of every header, then hand the packet to both checks
    def deliver(self, plane, port, frame, cycle):
        header = frame.tdata[0]
        packet = self.sent.get(ident_of(header))
        if packet is None:
            self.error(f"plane {plane.index} output {port}: unknown packet, first word "
                       f"{header:#066x}")
            return
        # A packet that a gang monitor reassembled has no start time of its own, so
        # it takes the current time, which is late by at most the packet's beats
        first_ps = getattr(frame, "sim_time_start", None)
        if first_ps is None:
            first_ps = get_sim_time("ps")
        packet.stamp[port] = self.check_source(plane, port, packet, header, first_ps)
        self.reorders[port].receive(plane.index, frame, cycle)
        plane.scoreboard.egress(port, frame, cycle)

    # Check the source field, and return whether the copy was stamped, so the
    # scoreboard expects that header whatever the model held when it was sent
    def check_source(self, plane, port, packet, header, first_ps):
        source = (header >> SOURCE_LSB) & SOURCE_BITS
        stamping = plane.model.stamp_source
        self.stamp_checked += 1

        # Around a STAMP_CTRL commit the read command may fall either side
        window = plane.stamp_window
        if window is not None:
            stamping = window.setting(packet, first_ps)
            if stamping is None:
                window.either += 1
                stamping = bool(source)
                if source not in (packet.src, 0):
                    self.error(f"plane {plane.index} output {port}: packet {packet.ident} has "
                               f"source {source}, expected {packet.src} or 0 around the "
                               f"STAMP_CTRL commit")
            if packet.src and plane.stamp_seen.get(port) == window.value != stamping:
                self.error(f"plane {plane.index} output {port}: packet {packet.ident} stamped "
                           f"under the old setting after one under the new")
            if packet.src:
                plane.stamp_seen[port] = stamping
        want = packet.src if stamping else 0
        if self.is_ganged(packet.src):
            self.gang_stamps += 1
        if source != want:
            self.error(f"plane {plane.index} output {port}: packet {packet.ident} from input "
                       f"{packet.src} delivered with source field {source}, expected {want}")
        return stamping

    # Follow each stream as the reorder releases it
    def released(self, port, source, cls, seq, ident, kind, cycle):
        queue = self.flows.get((source, port, cls), {}).get(seq)
        if not queue:
            self.error(f"output {port}: sequence {seq} from input {source} class {cls} released "
                       f"({kind or 'delivered'}) but never sent")
            return
        packet = queue.popleft()
        if kind is None:
            if ident != packet.ident:
                self.error(f"output {port}: sequence {seq} from input {source} class {cls} "
                           f"carries packet {ident}, sent as packet {packet.ident}")
            self.released_count += 1
            if self.window and self.window[0] <= cycle < self.window[1]:
                self.window_words[port] += self.output_slots(packet, port)
            return
        if port in packet.delivered and port not in packet.poisoned:
            self.error(f"output {port}: packet {packet.ident} delivered good on plane "
                       f"{packet.plane} but the reorder counted it lost ({kind})")
        self.losses[(packet.plane, port)] += 1
        packet.lost_at = kind

    def multicast_arrived(self, port, plane, ident, errored, cycle):
        packet = self.sent[ident]
        want = self.sprayers[packet.src].multicast_plane(packet.cls)
        if plane != want:
            self.error(f"output {port}: multicast packet {ident} of input {packet.src} class "
                       f"{packet.cls} came over plane {plane}, pinned to plane {want}")
        if errored:
            self.losses[(plane, port)] += 1
        else:
            self.multicast_seen[plane] += 1

    # Wait for every packet to leave, every credit to return and every hole to close
    def quiet(self):
        if any(generator is not None for generator in self.generators):
            return False
        if any(sprayer.pending() for sprayer in self.sprayers):
            return False
        if not all(plane.quiet() for plane in self.plane):
            return False
        return not any(reorder.waiting for reorder in self.reorders)

    async def drain(self, limit=20000):
        start = self.cycle
        while not self.quiet():
            if self.cycle - start > limit:
                self.error(f"traffic not drained after {limit} link cycles: "
                           f"{sum(plane.scoreboard.outstanding() for plane in self.plane)} "
                           f"packets outstanding, "
                           f"{sum(sprayer.pending() for sprayer in self.sprayers)} queued")
                return False
            await RisingEdge(self.dut.link_clk)
        while not all(adapter.settled() for plane in self.plane for adapter in plane.adapters):
            if self.cycle - start > limit:
                self.error("adapter free space not returned on every plane")
                return False
            await RisingEdge(self.dut.link_clk)
        self.log.info("planes: drained at link cycle %d", self.cycle)
        return True

    # Packets after the last one to arrive on each stream were lost on their plane
    def close_tails(self):
        for (source, port, cls), by_seq in self.flows.items():
            for seq, queue in by_seq.items():
                while queue:
                    packet = queue.popleft()
                    if port in packet.delivered and port not in packet.poisoned:
                        self.error(f"output {port}: packet {packet.ident} delivered good but "
                                   f"never released")
                    self.losses[(packet.plane, port)] += 1
                    packet.lost_at = "tail"

    async def balance(self, plane):
        """A plane's lost copies against its output counters and input drops."""
        await plane.cycles(SETTLE)
        unwritten_copies = Counter()
        unwritten_packets = Counter()
        lost_multicast = Counter()
        for packet in self.sent.values():
            if packet.plane != plane.index:
                continue
            outputs = packet.outputs(self.num_ports)
            if packet.outcome in (DROP_PROTOCOL, DROP_DISABLED):
                unwritten_packets[packet.src] += 1
                for port in outputs:
                    unwritten_copies[port] += 1
                if popcount(packet.mask) > 1:
                    for port in outputs:
                        lost_multicast[port] += 1
                continue
            if popcount(packet.mask) > 1:
                for port in outputs:
                    if port not in packet.delivered:
                        lost_multicast[port] += 1
        for port in range(self.num_ports):
            counted = 0
            for offset in list(REASON_OFFSET.values()) + [
                    regs.REG_STAT_OUT_POISONED_OFFSET]:
                counted += await plane.read_reg(stat_address(port, offset))
            seen = self.losses[(plane.index, port)] + lost_multicast[port]
            if seen != counted + unwritten_copies[port]:
                self.error(f"plane {plane.index} output {port}: {seen} copies lost at the "
                           f"destination, counters show {counted} poisoned or discarded and "
                           f"{unwritten_copies[port]} were dropped unwritten")
            elif seen:
                self.log.info("plane %d output %d: %d copies lost, %d counted at the output, "
                              "%d dropped unwritten", plane.index, port, seen, counted,
                              unwritten_copies[port])
            dropped = (await plane.read_reg(stat_address(port, regs.REG_STAT_IN_PROTO_OFFSET))
                       + await plane.read_reg(
                           stat_address(port, regs.REG_STAT_IN_DISABLED_OFFSET)))
            if dropped != unwritten_packets[port]:
                self.error(f"plane {plane.index} input {port}: IN_PROTO and IN_DISABLED "
                           f"read {dropped}, {unwritten_packets[port]} packets were dropped "
                           f"unwritten")
            in_plane = await plane.read_reg(stat_address(port, IN_PLANE_OFFSET))
            if in_plane != plane.plane_drops[port]:
                self.error(f"plane {plane.index} input {port}: IN_PLANE reads {in_plane}, "
                           f"expected {plane.plane_drops[port]}")

    async def each_plane(self, step):
        """Run a register step on every plane at once, each on its own APB port."""
        tasks = [cocotb.start_soon(step(plane)) for plane in self.plane]
        for task in tasks:
            await task

    def count_plane_drops(self):
        for packet in self.sent.values():
            plane = self.plane[packet.plane]
            if packet.outcome == DROP_PROTOCOL and getattr(packet, "plane_dropped", False):
                plane.plane_drops[packet.src] += 1

    def write_events(self):
        total = sum(reorder.out_of_order for reorder in self.reorders)
        with open(EVENTS_FILE, "a") as handle:
            handle.write(f"{OUT_OF_ORDER_EVENT} {total}\n")
        return total

    async def finish(self, statistics=True):
        """Drain, close the streams, balance the losses and read every counter."""
        drained = await self.drain()
        self.close_tails()
        if drained:
            self.count_plane_drops()
            await self.each_plane(self.balance)
            if statistics:
                await self.each_plane(lambda plane: plane.check_statistics())
        for plane in self.plane:
            plane.scoreboard.finish()
            self.errors.extend(f"plane {plane.index}: {text}" for text in plane.scoreboard.errors)
            for adapter in plane.adapters:
                self.errors.extend(adapter.errors)
            self.errors.extend(f"plane {plane.index}: {text}" for text in plane.tracker.errors)
            for key, counts in plane.tracker.open_sets().items():
                self.errors.append(f"plane {plane.index}: set {key} lanes saw {counts} "
                                   f"departures more than the slowest lane")
            if plane.tracker.checked:
                self.log.info("plane %d: %d departures of gang sets seen on all four lanes, "
                              "widest spread %d link cycles", plane.index, plane.tracker.checked,
                              plane.tracker.worst)
        out_of_order = self.write_events()
        timeouts = sum(reorder.timeouts for reorder in self.reorders)
        holes = sum(reorder.holes for reorder in self.reorders)
        skipped = sum(reorder.skipped for reorder in self.reorders)
        longest = max(reorder.longest_wait for reorder in self.reorders)
        sent = [sum(1 for packet in self.sent.values() if packet.plane == plane.index)
                for plane in self.plane]
        self.log.info("planes: %d packets sent (%s by plane), %d unicast released in order, "
                      "%d out-of-order arrivals, %d reorder timeouts closing %d holes, %d errored "
                      "skipped, %d lost in all, longest wait in a reorder buffer %d link cycles, "
                      "%d headers checked for their source, link cycles %d", len(self.sent), sent,
                      self.released_count, out_of_order, timeouts, holes, skipped,
                      sum(self.losses.values()), longest, self.stamp_checked, self.cycle)
        for text in self.errors[:20]:
            self.log.error("%s", text)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        return SimpleNamespace(out_of_order=out_of_order, timeouts=timeouts, holes=holes,
                               skipped=skipped, longest=longest)


__all__ = ["PlaneFabric", "PLANES", "REORDER_TIMEOUT", "knob", "stamp_header"]
