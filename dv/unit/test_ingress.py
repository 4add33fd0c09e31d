# Ingress stamp and residence tests

import bisect
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Timer
from cocotb.utils import get_sim_time

from unit_bench import CORE_PERIOD_PS, CheckError, get
from unit_defs import D
from crc16 import crc16

LINK_PERIOD_PS = 2560
LANES = 4
WORD_W = D["WORD_W"]
WORD_BYTES = D["WORD_BYTES"]
LANE_W = D["LANE_W"]
LANE_CODE_W = D["LANE_CODE_W"]
TIME_W = D["TIME_W"]
TIME_MOD = 1 << TIME_W

# A first word spends the cycle after its pop in the check stage, where it takes
# the time count as its stamp, and then crosses the row bus stages
STAMP_TO_ROW = D["ROW_STAGES"] + 1
POP_TO_ROW = STAMP_TO_ROW + 1

# Core cycles from the link edge that accepts a port's first word to its pop,
# the FIFO crossing with clock phase
ARRIVAL_MIN = 1
ARRIVAL_MAX = 6

# Core cycles after the last word sent for every word to leave the row bus
SETTLE = 60

# Time count at which the wrap test starts its traffic, before the wrap
WRAP_LEAD = 40


def header(mask, length, cls=0, seq=0):
    low = (mask << D["HDR_MASK_LSB"]) | (length << D["HDR_LEN_LSB"])
    low |= (cls << D["HDR_CLASS_LSB"]) | (seq << D["HDR_SEQ_LSB"])
    return low | (crc16(low, D["HDR_CHECKED_W"]) << D["HDR_CRC_LSB"])


def word_data(code):
    data = 0
    for lane in range(D["LANES"]):
        data |= ((code >> (lane * LANE_CODE_W)) & ((1 << LANE_W) - 1)) << (lane * LANE_W)
    return data


class Packet:
    """A packet as the adapter sends it, and what the ingress must make of it."""

    def __init__(self, rng, number, mask, length, bad_crc=False):
        self.number = number
        self.length = length
        self.words = []
        first = header(mask, length, seq=number % 4096)
        if bad_crc:
            first ^= 1 << D["HDR_CRC_LSB"]
        payload_lsb = D["HDR_W"]
        count = -(-length // WORD_BYTES)
        for index in range(count):
            body = rng.getrandbits(WORD_W - payload_lsb) << payload_lsb
            self.words.append(body | first if index == 0 else body | rng.getrandbits(payload_lsb))
        self.dropped = bad_crc
        self.pops = []
        self.flags = []
        self.stamps = []
        self.accepted = None


class IngressBench:
    """Four lanes driven on the link clock, their row buses watched on the core clock."""

    def __init__(self, dut, seed, max_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.max_cycles = max_cycles
        self.errors = []
        self.queues = [deque() for _ in range(LANES)]
        self.kicks = [Event() for _ in range(LANES)]
        self.expected = [deque() for _ in range(LANES)]
        self.open = [None] * LANES
        self.origin = None
        self.enable = [[(0, 0)] for _ in range(LANES)]
        self.gang = False
        self.watch_task = None
        self.seen_packets = 0
        self.arrivals = []
        self.last_pop = None
        self.mid_packet = 0
        self.exact = 0
        self.next_number = 0
        self.protocol_events = [0] * LANES
        self.dropped = [0] * LANES

        # Shared input vectors, written whole because lanes change them in one step
        self.tdata = 0
        self.tvalid = 0
        self.tlast = 0
        self.residence = 0

    def error(self, text):
        message = f"cycle {self.now()}: {text}"
        self.errors.append(message)
        self.log.error(message)
        if len(self.errors) >= 20:
            raise CheckError("too many errors, first: " + self.errors[0])

    def finish(self):
        if self.errors:
            raise CheckError(f"{len(self.errors)} errors, first: {self.errors[0]}")
        self.log.info("passed at cycle %d, %d packets checked", self.now(), self.seen_packets)

    # Time base
    def now(self):
        """Time count of the current core cycle, counted from the end of the core reset."""
        if self.origin is None:
            return -1
        return round((get_sim_time("ps") - self.origin) / CORE_PERIOD_PS)

    def core_cycle_at(self, time_ps):
        return (time_ps - self.origin) / CORE_PERIOD_PS

    async def start(self, gang=False):
        dut = self.dut
        self.gang = gang
        Clock(dut.core_clk, CORE_PERIOD_PS, unit="ps").start()
        await Timer(self.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
        Clock(dut.link_clk, LINK_PERIOD_PS, unit="ps").start()
        dut.core_rst_n.value = 0
        dut.link_rst_n.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        dut.cfg_row_gang.value = int(gang)
        dut.cfg_mode.value = D["MODE_ONE"]
        dut.cfg_in_enable.value = (1 << LANES) - 1
        dut.cfg_stamp_residence.value = 0
        for _ in range(10):
            await FallingEdge(dut.core_clk)
        dut.link_rst_n.value = 1
        dut.core_rst_n.value = 1

        # Find the first core cycle out of reset, whose time count is zero
        seen_reset = False
        for _ in range(100):
            await FallingEdge(dut.core_clk)
            if get(dut.core_rst):
                seen_reset = True
            elif seen_reset:
                self.origin = get_sim_time("ps")
                break
        if self.origin is None:
            raise CheckError("the core reset never ended")
        self.log.info("bench: core reset ended, %s", "lanes ganged" if gang else "four ports")
        for lane in range(LANES):
            cocotb.start_soon(self.drive(lane))
        self.watch_task = cocotb.start_soon(self.watch())

    # Residence enables, kept as change points in time-count order
    def set_enable(self, lane, value):
        history = self.enable[lane]
        if history[-1][1] != value:
            history.append((self.now(), value))
            self.residence = (self.residence & ~(1 << lane)) | (value << lane)
            self.dut.cfg_stamp_residence.value = self.residence

    def enable_at(self, lane, cycle):
        history = self.enable[lane]
        index = bisect.bisect_right(history, (cycle, 2)) - 1
        return history[max(index, 0)][1]

    def enables_between(self, lane, first, last):
        history = self.enable[lane]
        values = {self.enable_at(lane, first)}
        for cycle, value in history:
            if first < cycle <= last:
                values.add(value)
        return values

    # Link side
    def send(self, lane, words, idle=0):
        """Queue an AXI packet on a lane after some idle link cycles."""
        queue = self.queues[lane]
        queue.extend([None] * idle)
        for index, word in enumerate(words):
            queue.append((word, index == len(words) - 1))
        self.kicks[lane].set()

    async def drive(self, lane):
        dut = self.dut
        queue = self.queues[lane]
        bit = 1 << lane
        mask = ((1 << WORD_W) - 1) << (lane * WORD_W)
        while True:
            await FallingEdge(dut.link_clk)
            if not queue:
                self.tvalid &= ~bit
                dut.s_axis_tvalid.value = self.tvalid
                self.kicks[lane].clear()
                await self.kicks[lane].wait()
                continue
            item = queue[0]
            if item is None:
                self.tvalid &= ~bit
                dut.s_axis_tvalid.value = self.tvalid
                queue.popleft()
                continue
            data, last = item
            self.tdata = (self.tdata & ~mask) | (data << (lane * WORD_W))
            self.tlast = (self.tlast & ~bit) | (int(last) << lane)
            self.tvalid |= bit
            dut.s_axis_tdata.value = self.tdata
            dut.s_axis_tlast.value = self.tlast
            dut.s_axis_tvalid.value = self.tvalid
            if get(dut.s_axis_tready) & bit:
                queue.popleft()
                self.accepted(lane, data)

    def accepted(self, lane, data):
        # The word moves at the coming rising edge, half a link period ahead
        when = get_sim_time("ps") + LINK_PERIOD_PS // 2
        for packet in self.expected[lane]:
            if packet.accepted is None and packet.words[0] == data:
                packet.accepted = when
                break

    # Core side
    async def watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.core_clk)
            events = get(dut.m_evt_protocol)
            if events:
                for lane in range(LANES):
                    self.protocol_events[lane] += (events >> lane) & 1
            valid = get(dut.m_row_valid)
            if not valid:
                continue
            if get(dut.m_row_error) & valid:
                self.error(f"error flag on lanes {get(dut.m_row_error) & valid:#x}")
            cycle = self.now()
            first = get(dut.m_row_first)
            last = get(dut.m_row_last)
            stamped = get(dut.m_row_stamped)
            stamps = get(dut.m_row_stamp)
            codes = get(dut.m_row_data)
            words = []
            for lane in range(LANES):
                if (valid >> lane) & 1:
                    stamp = (stamps >> (lane * TIME_W)) & (TIME_MOD - 1)
                    data = word_data(codes >> (lane * D["CODE_W"]))
                    words.append((lane, (first >> lane) & 1, (last >> lane) & 1,
                                  (stamped >> lane) & 1, stamp, data))
            if self.gang:
                self.check_beat(cycle, valid, words)
            else:
                for word in words:
                    self.check_port_word(cycle, *word)

    def check_port_word(self, cycle, lane, first, last, stamped, stamp, data):
        if first:
            if self.open[lane] is not None:
                self.error(f"lane {lane}: first word inside packet {self.open[lane][0].number}")
            while self.expected[lane] and self.expected[lane][0].dropped:
                self.expected[lane].popleft()
            if not self.expected[lane]:
                self.error(f"lane {lane}: first word with no packet expected")
                return
            packet = self.expected[lane].popleft()
            self.open[lane] = (packet, 0)
            pop = cycle - POP_TO_ROW
            want_stamp = (cycle - STAMP_TO_ROW) % TIME_MOD
            want_flag = self.enable_at(lane, pop)
            if stamp != want_stamp or stamped != want_flag:
                self.error(f"lane {lane} packet {packet.number}: stamp {stamp:#x} and flag "
                           f"{stamped}, expected {want_stamp:#x} and {want_flag} (enable at the "
                           f"pop in cycle {pop})")
            if packet.accepted is not None:
                arrival = pop - self.core_cycle_at(packet.accepted)
                self.arrivals.append(arrival)
                if not ARRIVAL_MIN <= arrival <= ARRIVAL_MAX:
                    self.error(f"lane {lane} packet {packet.number}: popped {arrival:.2f} core "
                               f"cycles after its link edge")
            packet.flags.append(stamped)
            packet.pops.append(pop)
        if self.open[lane] is None:
            self.error(f"lane {lane}: word outside a packet")
            return
        packet, index = self.open[lane]
        if data != packet.words[index]:
            self.error(f"lane {lane} packet {packet.number}: word {index} differs")
        if stamped != packet.flags[0]:
            self.error(f"lane {lane} packet {packet.number}: word {index} flag {stamped}, "
                       f"first word {packet.flags[0]}")
        if not first and self.enable_at(lane, cycle - POP_TO_ROW) != packet.flags[0]:
            packet.split = True
        if last != (index == len(packet.words) - 1):
            self.error(f"lane {lane} packet {packet.number}: last flag {last} on word {index}")
        if last:
            self.open[lane] = None
            self.seen_packets += 1
            if getattr(packet, "split", False):
                self.mid_packet += 1
        else:
            self.open[lane] = (packet, index + 1)

    def check_beat(self, cycle, valid, words):
        if valid != (1 << LANES) - 1:
            self.error(f"gang beat on lanes {valid:#x} only")
            return
        leader = words[0]
        _, first, last, stamped, stamp, _ = leader
        for lane, lane_first, lane_last, lane_stamped, lane_stamp, _ in words[1:]:
            if (lane_first, lane_last, lane_stamped) != (first, last, stamped):
                self.error(f"lane {lane}: first, last and flag {lane_first, lane_last, lane_stamped}, "
                           f"leader {first, last, stamped}")
            if first and lane_stamp != stamp:
                self.error(f"lane {lane}: stamp {lane_stamp:#x}, leader {stamp:#x}")
        if first:
            while self.expected[0] and self.expected[0][0].dropped:
                self.expected[0].popleft()
            if not self.expected[0]:
                self.error("gang first beat with no packet expected")
                return
            packet = self.expected[0].popleft()
            self.open[0] = (packet, 0)
            pop = cycle - POP_TO_ROW
            want_stamp = (cycle - STAMP_TO_ROW) % TIME_MOD
            since = self.last_pop if self.last_pop is not None else 0
            allowed = self.enables_between(0, since, pop)
            if stamp != want_stamp or stamped not in allowed:
                self.error(f"gang packet {packet.number}: stamp {stamp:#x} and flag {stamped}, "
                           f"expected {want_stamp:#x} and one of {sorted(allowed)} (leader's "
                           f"enables from cycle {since} to {pop})")
            self.last_pop = pop
            self.exact += len(allowed) == 1
            packet.flags.append(stamped)
        if self.open[0] is None:
            self.error("gang beat outside a packet")
            return
        packet, beat = self.open[0]
        for lane, _, _, lane_stamped, _, data in words:
            index = 4 * beat + lane
            if index < len(packet.words) and data != packet.words[index]:
                self.error(f"gang packet {packet.number}: word {index} on lane {lane} differs")
        if stamped != packet.flags[0]:
            self.error(f"gang packet {packet.number}: beat {beat} flag {stamped}")
        if beat > 0 and self.enable_at(0, cycle - POP_TO_ROW) != packet.flags[0]:
            packet.split = True
        beats = -(-len(packet.words) // LANES)
        if last != (beat == beats - 1):
            self.error(f"gang packet {packet.number}: last flag {last} on beat {beat}")
        if last:
            self.open[0] = None
            self.seen_packets += 1
            if getattr(packet, "split", False):
                self.mid_packet += 1
        else:
            self.open[0] = (packet, beat + 1)

    # Traffic
    def new_packet(self, mask, bad_crc=False, length=None):
        if length is None:
            length = self.rng.randrange(D["MIN_BYTES"], D["MAX_BYTES"] + 1, 4)
        packet = Packet(self.rng, self.next_number, mask, length, bad_crc)
        self.next_number += 1
        return packet

    def send_port(self, lane, idle=0, bad_crc=False, length=None):
        mask = self.rng.randrange(1, 1 << LANES)
        packet = self.new_packet(mask, bad_crc, length)
        self.expected[lane].append(packet)
        self.dropped[lane] += bad_crc
        self.send(lane, packet.words, idle)
        return packet

    def send_gang(self, skew=0, bad_crc=False, length=None):
        """One gang packet, each lane delayed by up to skew idle link cycles."""
        packet = self.new_packet(1, bad_crc, length)
        self.expected[0].append(packet)
        self.dropped[0] += bad_crc
        beats = -(-len(packet.words) // LANES)
        for lane in range(LANES):
            share = []
            for beat in range(beats):
                index = 4 * beat + lane
                share.append(packet.words[index] if index < len(packet.words) else 0)
            self.send(lane, share, self.rng.randrange(skew + 1))
        return packet

    def backlog(self):
        return max(len(queue) for queue in self.queues)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.core_clk)
            if self.now() > self.max_cycles:
                raise CheckError(f"watchdog: test still running after {self.max_cycles} cycles")

    async def drain(self):
        while self.backlog():
            await self.cycles(10)
        await self.cycles(SETTLE)
        for lane in range(LANES):
            left = [packet.number for packet in self.expected[lane] if not packet.dropped]
            if left or self.open[lane] is not None:
                self.error(f"lane {lane}: packets {left} never left the row bus")
            self.expected[lane] = deque(packet for packet in self.expected[lane]
                                        if not packet.dropped)

        # Count each dropped header once, at the leader of a gang
        for lane in range(LANES):
            want = self.dropped[lane] if not self.gang or lane == 0 else 0
            if self.protocol_events[lane] != want:
                self.error(f"lane {lane}: {self.protocol_events[lane]} protocol errors, "
                           f"expected {want}")


@cocotb.test()
async def test_port_stamps(dut):
    """Port stamps are the pop cycle and each packet takes the enable of its pop."""
    bench = IngressBench(dut, cocotb.RANDOM_SEED, 40000)
    await bench.start()
    rng = bench.rng

    # Send back to back with short gaps, a few headers dropped, enables flipping often
    sent = 0
    for phase, (toggle_min, toggle_max) in enumerate(((400, 400), (2, 30), (1, 4))):
        toggles = {lane: bench.now() + rng.randrange(toggle_min, toggle_max + 1)
                   for lane in range(LANES)}
        for lane in range(LANES):
            for _ in range(60):
                bad = rng.random() < 0.05
                bench.send_port(lane, idle=rng.choice((0, 0, 0, 1, 3)), bad_crc=bad)
                sent += 1
        while bench.backlog():
            await bench.cycles(1)
            for lane in range(LANES):
                if bench.now() >= toggles[lane]:
                    bench.set_enable(lane, 1 - bench.enable_at(lane, bench.now()))
                    toggles[lane] = bench.now() + rng.randrange(toggle_min, toggle_max + 1)
        await bench.drain()
        bench.log.info("ports: phase %d done at cycle %d, %d packets sent, %d checked, %d with "
                       "the enable changed inside", phase, bench.now(), sent, bench.seen_packets,
                       bench.mid_packet)
    if bench.mid_packet == 0:
        bench.error("no packet saw the enable change while it was open")
    if bench.arrivals:
        bench.log.info("ports: pops %.2f to %.2f core cycles after the link edge",
                       min(bench.arrivals), max(bench.arrivals))
    bench.finish()


@cocotb.test()
async def test_gang_stamps(dut):
    """A gang packet takes the leader's enable and the stamp of its first beat on every lane."""
    bench = IngressBench(dut, cocotb.RANDOM_SEED, 40000)
    await bench.start(gang=True)
    rng = bench.rng

    # Hold the members at the opposite of the leader, so a member's own enable shows
    def flip_leader():
        value = 1 - bench.enable_at(0, bench.now())
        bench.set_enable(0, value)
        for lane in range(1, LANES):
            bench.set_enable(lane, 1 - value)

    for lane in range(1, LANES):
        bench.set_enable(lane, 1)
    sent = 0
    for phase, (toggle_min, toggle_max, skew) in enumerate(((300, 300, 0), (2, 30, 4),
                                                            (1, 6, 2))):
        toggle = bench.now() + rng.randrange(toggle_min, toggle_max + 1)
        for _ in range(80):
            bench.send_gang(skew=skew, bad_crc=rng.random() < 0.05)
            sent += 1
        while bench.backlog():
            await bench.cycles(1)
            if bench.now() >= toggle:
                flip_leader()
                toggle = bench.now() + rng.randrange(toggle_min, toggle_max + 1)
        await bench.drain()
        bench.log.info("gang: phase %d done at cycle %d, lane skew up to %d, %d packets sent, "
                       "%d checked, %d with one enable allowed, %d with the enable changed "
                       "inside", phase, bench.now(), skew, sent, bench.seen_packets, bench.exact,
                       bench.mid_packet)
    if bench.mid_packet == 0:
        bench.error("no gang packet saw the enable change while it was open")
    if bench.exact < bench.seen_packets // 2:
        bench.error(f"only {bench.exact} gang packets had one enable allowed")
    bench.finish()


@cocotb.test()
async def test_stamp_wrap(dut):
    """The 24-bit time count wraps to zero, and the stamps with it."""
    full = bool(os.environ.get("MCQ_WRAP_FULL"))
    bench = IngressBench(dut, cocotb.RANDOM_SEED, TIME_MOD + 20000)
    await bench.start()
    rng = bench.rng
    for lane in range(LANES):
        bench.set_enable(lane, 1)
    target = TIME_MOD - WRAP_LEAD

    # Count up to shortly before the wrap, or load the counts there
    # The full count takes about 2^24 core cycles, far too long for every run,
    # so by default every lane's count and its checker's count are loaded
    # with the same value in one cycle while the lanes are idle.
    bench.watch_task.cancel()
    if full:
        bench.log.info("wrap: running idle from cycle %d to %d", bench.now(), target)
        await Timer((target - bench.now()) * CORE_PERIOD_PS - CORE_PERIOD_PS // 2, unit="ps")
        await FallingEdge(dut.core_clk)
        if bench.now() != target:
            raise CheckError(f"wrap: landed in cycle {bench.now()}, expected {target}")
    else:
        await bench.cycles(20)
        bench.log.info("wrap: loading time count %#x in cycle %d", target, bench.now())
        for lane in range(LANES):
            core = dut.g_lane[lane].u_ingress.u_core
            core.time_reg.value = target
            core.u_mcq_ingress_core_check.time_reg.value = target
        shift = target - bench.now()
        bench.origin -= shift * CORE_PERIOD_PS
        for history in bench.enable:
            history[:] = [(cycle + shift, value) for cycle, value in history]
    bench.watch_task = cocotb.start_soon(bench.watch())

    # Keep every lane busy across the wrap, short packets, one lane's enable flipping
    stamps = []
    original = bench.check_port_word

    def record(cycle, lane, first, last, stamped, stamp, data):
        if first:
            stamps.append(stamp)
        original(cycle, lane, first, last, stamped, stamp, data)

    bench.check_port_word = record
    for lane in range(LANES):
        for _ in range(40):
            bench.send_port(lane, length=rng.choice((32, 64, 96)))
    while bench.backlog():
        await bench.cycles(1)
        if rng.random() < 0.1:
            bench.set_enable(3, 1 - bench.enable_at(3, bench.now()))
    await bench.drain()
    before = [stamp for stamp in stamps if stamp >= TIME_MOD // 2]
    after = [stamp for stamp in stamps if stamp < TIME_MOD // 2]
    bench.log.info("wrap: %d first words, %d stamped before the wrap (last %#x), %d after "
                   "(first %#x)", len(stamps), len(before), max(before, default=0), len(after),
                   min(after, default=0))
    if not before or not after:
        bench.error("wrap: the stamps do not straddle the wrap of the time count")
    bench.finish()
