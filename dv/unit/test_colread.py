# Column reader tests

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from colread_model import (CODE_EXAMPLES, CORRECTED, DATA_POSITIONS, ERROR_BIT, GANG_LANES,
                           LANE_CODE_W, LANE_MASK, LANE_W, LANES, MARK_BIT, PARITY_BIT,
                           SATURATED, STAMP_LSB, TICK_PERIOD, TIME_MASK, UNCORRECTABLE, AGED_BIT,
                           ColreadModel, GangPacket, Packet, Word, age_tick_due, check_bit,
                           data_bit, header, lane_check, lane_decode, lane_encode,
                           residence_value, word_decode)
from unit_bench import CORE_PERIOD_PS, Bench, CheckError, get
from unit_defs import D

LINK_PERIOD_PS = 2560
EG_CREDITS = D["EG_FIFO_DEPTH"]
RAM_W = D["RAM_W"]

# Core cycles from a read command to the tree output
TREE_LATENCY = D["XP_RD_LAT"] + D["TREE_STAGES"]

# Core cycles that every event must have settled in after the last egress word, and
# the core cycles after the last command by which every egress word must be out
SETTLE = 40
DRAIN_LIMIT = 4000


class ColreadBench(Bench):
    """Column stand-in on the core side and an egress sink on the link side."""

    def __init__(self, dut, seed, max_cycles):
        super().__init__(dut, seed, max_cycles)
        self.ports = len(dut.s_rd_valid)
        self.model = ColreadModel()
        self.commands = []
        self.reads_due = {}
        self.credits = EG_CREDITS
        self.count = 0
        self.in_reset = True
        self.gap_max = 3
        self.credit_waits = 0

        # Gang lane of the reader, the other lanes' poison to drive by cycle and the
        # reader's own poison expected by cycle
        self.lane = None
        self.poison_drive = {}
        self.poison_expect = {}
        self.poison_noise = False

        # Source stamp enable, random between header commands while stamp_noise is set
        self.stamp_noise = False
        self.poison_checked = 0

        # Egress sink state
        self.ready_level = 1.0
        self.hold_link_cycles = 0
        self.accept_limit = None
        self.received = 0
        self.egress_open = False
        self.shown = None
        self.link_armed = False
        self.core_resetting = False

        # Expectations matched so far and the command cycle of each word
        self.command_cycle = {}
        self.ecc_seen = 0
        self.packets_seen = 0
        self.residence_seen = 0
        self.residence_values = []
        self.congested_seen = 0
        self.header_stamps = []
        self.latency = {}
        self.age_ticks = []

    # Keep running after many errors, so that a failed test still drains its reads and the
    # read checker sees no command left without its data when the next test starts
    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.errors.append(message)
        if len(self.errors) <= 20:
            self.log.error(message)

    async def start(self):
        dut = self.dut
        Clock(dut.core_clk, CORE_PERIOD_PS, unit="ps").start()
        await Timer(self.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
        Clock(dut.link_clk, LINK_PERIOD_PS, unit="ps").start()
        dut.m_axis_tready.value = 0
        dut.cfg_gang.value = 0
        dut.cfg_lane.value = 0
        dut.cfg_stamp_source.value = 0
        cocotb.start_soon(self.link_loop())
        await FallingEdge(dut.core_clk)

    async def step(self):
        await FallingEdge(self.dut.core_clk)
        self.cycle += 1
        if not self.in_reset:
            self.count += 1
        if self.cycle > self.max_cycles:
            raise CheckError(f"watchdog: test still running after {self.max_cycles} cycles")

    # Drive the column inputs idle
    def drive_idle(self):
        dut = self.dut
        dut.s_rd_data.value = 0
        dut.s_rd_valid.value = 0
        dut.s_meta_valid.value = 0
        dut.s_meta_first.value = 0
        dut.s_meta_last.value = 0
        dut.s_meta_drop.value = 0
        dut.s_meta_filler.value = 0
        dut.s_meta_row.value = 0
        dut.s_meta_class.value = 0
        dut.s_meta_pad.value = 0
        dut.s_gang_poison.value = self.rng.randrange(1 << 3) if self.poison_noise else 0
        dut.cfg_stamp_source.value = self.rng.randrange(2) if self.stamp_noise else 0

    # Assert the link resets before the core reset and release them first
    async def reset(self, cycles=8):
        dut = self.dut
        self.in_reset = True
        self.drive_idle()
        await FallingEdge(dut.link_clk)
        dut.link_rst.value = 1
        dut.link_core_rst.value = 1
        self.link_armed = True
        await FallingEdge(dut.core_clk)
        dut.core_rst.value = 1
        for _ in range(cycles):
            await self.step()
        await FallingEdge(dut.link_clk)
        dut.link_rst.value = 0
        dut.link_core_rst.value = 0
        await self.release_core("reset")

    # Release the core reset four cycles after the link side
    async def release_core(self, what):
        for _ in range(4):
            await self.step()
        self.dut.core_rst.value = 0
        self.in_reset = False
        self.count = 0
        self.credits = EG_CREDITS
        self.log.info("%s released at core cycle %d", what, self.cycle)

    # Apply the core reset alone while the egress port holds off, and expect a filler
    # only if the port was inside a packet
    async def core_reset(self, cycles=8):
        dut = self.dut
        self.expect_settled("before the core reset")
        inside = self.egress_open
        self.cut_egress(core=True)
        self.log.info("core reset alone at cycle %d, egress port %s a packet", self.cycle,
                      "inside" if inside else "outside")
        await FallingEdge(dut.link_clk)
        self.core_resetting = True
        dut.link_core_rst.value = 1
        await FallingEdge(dut.core_clk)
        self.in_reset = True
        dut.core_rst.value = 1
        self.accept_limit = None
        self.drive_idle()
        for _ in range(cycles):
            await self.step()
        await FallingEdge(dut.link_clk)
        dut.link_core_rst.value = 0
        await self.release_core("core reset")

    # Apply the link reset alone while the egress port holds off. The port drops the
    # rest of a packet it was inside and keeps everything else.
    async def link_reset(self, link_cycles=8):
        dut = self.dut
        self.expect_settled("before the link reset")
        inside = self.egress_open
        self.cut_egress(core=False)
        self.log.info("link reset alone at cycle %d, egress port %s a packet", self.cycle,
                      "inside" if inside else "outside")
        released = []

        async def pulse():
            await FallingEdge(dut.link_clk)
            dut.link_rst.value = 1
            for _ in range(link_cycles):
                await FallingEdge(dut.link_clk)
            self.accept_limit = None
            dut.link_rst.value = 0
            released.append(self.cycle)

        # Keep the core side running, because the link reset leaves it alone
        cocotb.start_soon(pulse())
        while not released:
            self.sample()
            self.issue()
            await self.step()
        self.log.info("link reset released at core cycle %d", released[0])

    # Drop the expected rest of the packet the port is inside. A core reset also clears
    # every later word from the FIFO and ends the packet with a filler.
    def cut_egress(self, core):
        egress = self.model.egress
        kept = egress[:self.received]
        later = egress[self.received:]
        if self.egress_open:
            current = kept[-1][3]
            while later and later[0][3] is current:
                later.pop(0)
        if core:
            if self.egress_open:
                kept.append((0, True, True, kept[-1][3]))
            later = []
        self.model.egress = kept + later

    # Make the reader a lane of an output gang, or a port for None. The reader must be idle.
    def set_lane(self, lane, port_lane=0):
        self.expect_settled("before the gang lane changes")
        self.lane = lane
        self.poison_checked = 0
        self.dut.cfg_gang.value = int(lane is not None)
        self.dut.cfg_lane.value = port_lane if lane is None else lane
        self.log.info("reader now %s", "a port" if lane is None else f"gang lane {lane}")

    def expect_settled(self, when):
        model = self.model
        pending = (len(model.ecc_events) - self.ecc_seen, len(model.packet_events)
                   - self.packets_seen, len(model.residence) - self.residence_seen)
        if self.commands or self.reads_due or any(pending):
            self.error(f"stimulus: commands, reads or events (ECC, packet, residence) "
                       f"{pending} still pending {when}")

    # Queue a packet's commands behind a random gap. A stuck packet has its words
    # dropped once egress credit runs out, and a filler follows them.
    def send(self, packet, stuck=False):
        if packet.age is not None:
            packet.stamp = (self.count - packet.age) & TIME_MASK
        self.model.read(packet)
        packet.stuck = stuck
        gap = self.rng.randrange(self.gap_max + 1)
        self.commands.extend([None] * gap)
        for index in range(len(packet.words)):
            self.commands.append((packet, index))
        if stuck:
            self.commands.append((packet, None))

    # Issue the next command if it has the egress credit it needs
    def issue(self):
        dut = self.dut
        self.drive_idle()
        others = self.poison_drive.pop(self.cycle, None)
        if others is not None:
            dut.s_gang_poison.value = others
        due = self.reads_due.pop(self.cycle, None)
        if due is not None:
            row, word = due
            dut.s_rd_data.value = word << (row * RAM_W)
            dut.s_rd_valid.value = 1 << row
        if not self.commands:
            return
        command = self.commands[0]
        if command is None:
            self.commands.pop(0)
            return
        packet, index = command

        # Drop the rest of a stuck packet once the credit has run out
        if packet.stuck and index is not None and packet.dropped_from is None \
                and self.credits == 0 and index > 0:
            packet.dropped_from = index
            self.model.drop_from(packet, index)
        drop = packet.dropped_from is not None and index is not None
        if index is None and packet.dropped_from is None:
            self.commands.pop(0)
            return
        if not drop and self.credits == 0:
            self.credit_waits += 1
            return
        self.commands.pop(0)
        if not drop:
            self.credits -= 1
        dut.s_meta_valid.value = 1
        dut.s_meta_row.value = packet.row
        dut.s_meta_class.value = packet.cls
        dut.s_meta_drop.value = int(drop)
        if index is None:
            dut.s_meta_filler.value = 1
            dut.s_meta_last.value = 1
            return
        last = index == len(packet.words) - 1
        dut.s_meta_first.value = int(index == 0)
        if index == 0:
            stamp = packet.source_stamp if packet.lane == 0 else self.rng.randrange(2)
            dut.cfg_stamp_source.value = int(stamp)
        dut.s_meta_last.value = int(last)
        dut.s_meta_pad.value = int(index in packet.pads)
        if last:
            self.expect_poison(packet)
        self.command_cycle[(id(packet), index)] = (self.cycle, self.count)
        if index == 0:
            value = self.model.stamp_header(packet, self.count)
            if value is not None:
                self.header_stamps.append(value)
        self.reads_due[self.cycle + D["XP_RD_LAT"]] = (packet.row, packet.stored(index))

    # Expect the reader's poison one cycle after the last word leaves the tree, and give it
    # the other lanes' poison in that cycle, as the other readers of the gang would
    def expect_poison(self, packet):
        due = self.cycle + TREE_LATENCY + 1
        self.poison_expect[due] = int(packet.lane_error(packet.lane))
        if self.lane is not None and packet.slices is not None:
            others = [(self.lane + 1 + number) % GANG_LANES for number in range(GANG_LANES - 1)]
            self.poison_drive[due] = sum(int(packet.lane_error(lane)) << bit
                                         for bit, lane in enumerate(others))

    # Check that one kind of event keeps a fixed delay after its command
    def check_latency(self, kind, packet, index):
        issued = self.command_cycle.get((id(packet), index))
        if issued is None:
            self.error(f"{kind} event for word {index} of {packet} before its command")
            return
        delay = self.cycle - issued[0]
        if delay < TREE_LATENCY:
            self.error(f"{kind} event {delay} cycles after the command of word {index} of "
                       f"{packet}, before the tree output")
        expected = self.latency.setdefault(kind, delay)
        if delay != expected:
            self.error(f"{kind} event {delay} cycles after the command of word {index} of "
                       f"{packet}, other words took {expected}")

    # Sample the event and credit outputs of the cycle
    def sample(self):
        dut = self.dut
        model = self.model
        if self.in_reset:
            return
        expected = self.poison_expect.pop(self.cycle, 0)
        seen = get(dut.m_gang_poison)
        if seen != expected:
            self.error(f"m_gang_poison {seen}, expected {expected}")
        self.poison_checked += expected
        returned = get(dut.m_eg_credit_return)
        self.credits += returned
        if self.credits > EG_CREDITS:
            self.error(f"{returned} egress credits returned, {self.credits} held of {EG_CREDITS}")
            self.credits = EG_CREDITS

        # ECC events, one word per cycle and one event per word in error
        seen = (get(dut.m_evt_data_corr), get(dut.m_evt_data_uncorr))
        if any(seen):
            if self.ecc_seen >= len(model.ecc_events):
                self.error(f"ECC events (corrected, uncorrectable) {seen} with no word in error "
                           f"pending")
            else:
                status, packet, index = model.ecc_events[self.ecc_seen]
                self.ecc_seen += 1
                expected = (int(status == CORRECTED), int(status == UNCORRECTABLE))
                if seen != expected:
                    self.error(f"ECC events (corrected, uncorrectable) {seen} for word {index} of "
                               f"{packet}, expected {expected}")
                self.check_latency("ECC", packet, index)

        # Packet events, one per packet whose last word enters the FIFO
        if get(dut.m_evt_packet_out):
            seen = (get(dut.m_evt_out_class), get(dut.m_evt_out_bytes),
                    get(dut.m_evt_out_poisoned))
            if self.packets_seen >= len(model.packet_events):
                self.error(f"packet event {seen} with no packet pending")
            else:
                cls, length, poisoned, packet = model.packet_events[self.packets_seen]
                self.packets_seen += 1
                if seen != (cls, length, poisoned):
                    self.error(f"packet event (class, bytes, poisoned) {seen} for {packet}, "
                               f"expected {(cls, length, poisoned)}")
                self.check_latency("packet", packet, len(packet.words) - 1)

        # Residence times, one per first word, each with the crosspoint's mark
        congested = get(dut.m_evt_congested)
        if get(dut.m_evt_res_valid):
            self.check_residence(get(dut.m_evt_res_time), congested)
        elif congested:
            self.error("m_evt_congested without m_evt_res_valid")

        # Check the age tick, due only in the cycle after a toggle of the time base bit
        tick = get(dut.m_age_tick)
        if tick:
            self.age_ticks.append(self.count)
        if tick != int(age_tick_due(self.count)):
            self.error(f"m_age_tick {tick} at count {self.count} from the core reset")

    # Load the time base and the checker's copy of it while the reader is idle
    # Counting to a toggle of the age bit takes 2^22 core cycles, far too long for a run, so
    # the count is loaded shortly before one. The target must have the age bit of the count it
    # replaces, because the reader keeps the bit's last value to find the toggle.
    def load_time(self, target):
        if (target >> D["AGE_BIT"]) & 1 != (self.count >> D["AGE_BIT"]) & 1:
            raise CheckError(f"stimulus: time base load of {target:#x} moves the age bit")
        self.expect_settled(f"before the time base load of {target:#x}")
        self.dut.now_reg.value = target
        self.dut.u_mcq_colread_check.time_reg.value = target
        self.log.info("time base loaded with %#x at cycle %d", target, self.cycle)
        self.count = target

    # Match a residence time against the command count and the stamp as read
    def check_residence(self, time, congested=0):
        model = self.model
        if self.residence_seen >= len(model.residence):
            self.error(f"residence {time} with no first word pending")
            return
        packet = model.residence[self.residence_seen]
        self.residence_seen += 1
        self.check_latency("residence", packet, 0)
        self.congested_seen += congested
        if congested != int(packet.congested):
            self.error(f"m_evt_congested {congested} with the residence of {packet}, expected "
                       f"{int(packet.congested)}")
        issued = self.command_cycle.get((id(packet), 0))
        if issued is None:
            return
        word = packet.stored(0)
        expected = residence_value(word, issued[1])
        self.residence_values.append(((issued[1] - (word >> STAMP_LSB)) & TIME_MASK,
                                      (word >> AGED_BIT) & 1, expected))
        if time != expected:
            stamp = (word >> STAMP_LSB) & TIME_MASK
            self.error(f"residence {time:#06x} for {packet}, expected {expected:#06x} "
                       f"(stamp {stamp:#08x}, command at count {issued[1]})")

    # Take words at the egress port and check the framing
    async def link_loop(self):
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.link_clk)
            if self.hold_link_cycles:
                self.hold_link_cycles -= 1
                ready = 0
            elif self.accept_limit is not None and self.received >= self.accept_limit:
                ready = 0
            else:
                ready = int(self.rng.random() < self.ready_level)
            dut.m_axis_tready.value = ready
            if not self.link_armed:
                continue
            valid = get(dut.m_axis_tvalid)
            if get(dut.link_rst):
                if valid:
                    self.error("m_axis_tvalid high during the link reset")
                self.shown = None
                self.egress_open = False
                continue
            beat = (get(dut.m_axis_tdata), get(dut.m_axis_tlast), get(dut.m_axis_tuser))

            # Check the no-gap rule and a stable word while it waits. The filler of a
            # core reset replaces the word on offer, so both checks rest until it moves.
            if self.core_resetting:
                self.shown = None
                if not self.egress_open and not self.in_reset and not get(dut.link_core_rst):
                    self.core_resetting = False
            if self.egress_open and not valid and not self.core_resetting:
                self.error("m_axis_tvalid low inside a packet")
            if self.shown is not None and (not valid or beat != self.shown):
                self.error("egress word changed or withdrawn before it moved")
            self.shown = beat if valid and not ready else None
            if not (valid and ready):
                continue

            data, last, user = beat
            if user and not last:
                self.error("m_axis_tuser on a word that is not last")
            if self.received >= len(model.egress):
                self.error(f"egress word {data:#x} last {last} user {user} with none expected")
                continue
            expected_data, expected_last, expected_user, packet = model.egress[self.received]
            self.received += 1
            if (data, last, user) != (expected_data, int(expected_last), int(expected_user)):
                self.error(f"egress word {self.received - 1} of {packet}: data {data:#x} last "
                           f"{last} user {user}, expected data {expected_data:#x} last "
                           f"{int(expected_last)} user {int(expected_user)}")
            self.egress_open = not last

    # Run the column until a condition holds
    async def advance(self, condition):
        while not condition():
            self.sample()
            self.issue()
            await self.step()

    # Run until every command has left, every word is out and the events settle
    async def run(self, label, words=None):
        model = self.model
        quiet = 0
        draining = 0
        while quiet < SETTLE:
            self.sample()
            self.issue()
            await self.step()
            target = len(model.egress) if words is None else words
            issuing = self.commands or self.reads_due
            draining = 0 if issuing else draining + 1
            waiting = self.received < target and draining < DRAIN_LIMIT
            quiet = 0 if issuing or waiting else quiet + 1
        self.drive_idle()

        # Expect every event and every credit back, or the words asked for with the
        # rest held at the port
        missing = []
        if self.received != target:
            missing.append(f"{target - self.received} egress words")
        if self.ecc_seen != len(model.ecc_events):
            missing.append(f"{len(model.ecc_events) - self.ecc_seen} ECC events")
        if self.packets_seen != len(model.packet_events):
            missing.append(f"{len(model.packet_events) - self.packets_seen} packet events")
        if self.residence_seen != len(model.residence):
            missing.append(f"{len(model.residence) - self.residence_seen} residence times")
        if words is None and self.credits != EG_CREDITS:
            missing.append(f"{EG_CREDITS - self.credits} egress credits")
        if missing:
            self.error(f"{label}: missing " + ", ".join(missing))
        delays = ", ".join(f"{kind} {delay}" for kind, delay in sorted(self.latency.items()))
        self.log.info("%s: event delays after the command in core cycles: %s", label,
                      delays or "none")
        corrected = sum(1 for event in model.ecc_events if event[0] == CORRECTED)
        self.log.info("%s: %d words out, %d corrected and %d uncorrectable words, %d packets "
                      "(%d poisoned), %d cycles waiting for egress credit, by cycle %d", label,
                      self.received, corrected, len(model.ecc_events) - corrected,
                      len(model.packet_events), sum(event[2] for event in model.packet_events),
                      self.credit_waits, self.cycle)


# Stimulus helpers
def random_data(rng):
    return rng.getrandbits(D["WORD_W"])


# Residence ranges of the random packets, in core cycles from the stamp to the send
RES_LIMIT = 1 << D["HDR_RES_W"]
GUARD_LIMIT = 1 << D["AGE_BIT"]
AGE_RANGES = ((0.6, 0, 1000), (0.1, 1000, RES_LIMIT - 100), (0.1, RES_LIMIT - 100, RES_LIMIT + 100),
              (0.1, RES_LIMIT + 100, GUARD_LIMIT), (0.1, GUARD_LIMIT, TIME_MASK + 1))


def random_age(rng):
    pick = rng.random()
    for share, low, high in AGE_RANGES:
        if pick < share:
            return rng.randrange(low, high)
        pick -= share
    return 0


def random_packet(rng, ports, words=None, cls=None, name=""):
    """A packet stamped at a random age, half of them stamped at ingress, a few aged."""
    words = words or rng.randrange(1, D["MAX_WORDS"] + 1)
    cls = rng.randrange(D["CLASSES"]) if cls is None else cls
    length = rng.randrange(max(D["MIN_BYTES"], (words - 1) * 32 + 4), words * 32 + 1, 4)
    first = (random_data(rng) & ~((1 << 64) - 1)) | header(length, cls, rng.randrange(1, 1 << 32))
    data = [first] + [random_data(rng) for _ in range(words - 1)]
    packet = Packet(rng.randrange(ports), cls, [Word(value) for value in data], name=name)
    packet.age = random_age(rng)
    packet.residence_stamp = rng.random() < 0.5
    packet.aged = rng.random() < 0.03
    return packet


def random_gang_packet(rng, ports, lane, words=None, cls=None, name=""):
    """A packet of an output gang as lane ``lane`` holds it, pads with random content."""
    packet = random_packet(rng, ports, words=words, cls=cls, name=name)
    beats = -(-len(packet.words) // GANG_LANES)
    pad_data = {(pad_lane, beats - 1): Word(random_data(rng)) for pad_lane in range(GANG_LANES)
                if (beats - 1) * GANG_LANES + pad_lane >= len(packet.words)}
    gang_packet = GangPacket(packet.row, packet.cls, packet.words, lane, pad_data, name=name)
    gang_packet.age = packet.age
    gang_packet.residence_stamp = packet.residence_stamp
    gang_packet.aged = packet.aged
    return gang_packet


def single_flip(rng, lane, position):
    """One stored bit of a lane: a data bit for 'data', else check bit 0 to 7."""
    if position == "data":
        return [data_bit(lane, rng.randrange(LANE_W))]
    return [check_bit(lane, position)]


def double_flip(rng, lane):
    return [lane * LANE_CODE_W + bit for bit in rng.sample(range(LANE_CODE_W), 2)]


def high_syndrome_flip(rng, lane):
    """Three data bits whose positions give odd parity and a syndrome above 71."""
    while True:
        bits = rng.sample(range(LANE_W), 3)
        syndrome = DATA_POSITIONS[bits[0]] ^ DATA_POSITIONS[bits[1]] ^ DATA_POSITIONS[bits[2]]
        if syndrome >= LANE_CODE_W:
            return [data_bit(lane, bit) for bit in bits]


def place(rng, packet, flips, where):
    """Put flips on the first, a middle or the last word of a packet."""
    count = len(packet.words)
    index = {"first": 0, "last": count - 1,
             "middle": rng.randrange(1, count - 1) if count > 2 else count - 1}[where]
    packet.words[index].flips += tuple(flips)
    return index


async def start_bench(dut, seed_offset, max_cycles, ready_level=1.0, lane=None):
    bench = ColreadBench(dut, cocotb.RANDOM_SEED + seed_offset, max_cycles)
    await bench.start()
    await bench.reset()
    bench.ready_level = ready_level
    bench.set_lane(lane)
    return bench


@cocotb.test()
async def test_code_examples(dut):
    """The encoder gives the worked check values, and those lanes pass through intact."""
    bench = await start_bench(dut, 0, 2000)
    for data, check in CODE_EXAMPLES:
        seen = lane_check(data)
        bench.log.info("code: data %#018x check %#04x, expected %#04x", data, seen, check)
        if seen != check:
            bench.error(f"encoder gives check {seen:#04x} for {data:#018x}, expected {check:#04x}")

    # Check the model decoder on every single and double flip of one lane
    data = bench.rng.getrandbits(LANE_W)
    code = lane_encode(data)
    wrong = 0
    for first in range(LANE_CODE_W):
        if lane_decode(code ^ (1 << first)) != (data, CORRECTED):
            wrong += 1
        for second in range(first + 1, LANE_CODE_W):
            flipped = code ^ (1 << first) ^ (1 << second)
            if lane_decode(flipped) != (flipped & LANE_MASK, UNCORRECTABLE):
                wrong += 1
    bench.log.info("code: model decoder tried on %d single and %d double flips, %d wrong",
                   LANE_CODE_W, LANE_CODE_W * (LANE_CODE_W - 1) // 2, wrong)
    if wrong:
        bench.error(f"model decoder wrong on {wrong} single or double flips")

    # Send the example values as the lanes of a second word, clean and then with a data bit flipped
    lanes = [CODE_EXAMPLES[lane % len(CODE_EXAMPLES)][0] for lane in range(LANES)]
    data = sum(value << (lane * LANE_W) for lane, value in enumerate(lanes))
    for flips in ((), (data_bit(0, 0),)):
        packet = random_packet(bench.rng, bench.ports, words=2, name="examples")
        packet.words[1] = Word(data, flips)
        bench.send(packet)
    await bench.run("code examples")
    bench.finish()


@cocotb.test()
async def test_clean_backpressure(dut):
    """Clean packets of every size from every row arrive whole under egress backpressure."""
    bench = await start_bench(dut, 1, 40000, ready_level=0.6)
    rng = bench.rng
    for number in range(120):
        bench.send(random_packet(rng, bench.ports, name=f"clean {number}"))
        if number % 40 == 39:
            bench.hold_link_cycles = 200
            await bench.run(f"clean packets {number - 39} to {number}")
    bench.finish()


@cocotb.test()
async def test_single_bit_errors(dut):
    """A single-bit error at each code position class of each lane is corrected and counted once."""
    bench = await start_bench(dut, 2, 20000, ready_level=0.7)
    rng = bench.rng
    positions = ["data"] + list(range(D["CHECK_W"]))
    number = 0
    for lane in range(LANES):
        for position in positions:
            for where in ("first", "middle", "last"):
                packet = random_packet(rng, bench.ports, words=rng.randrange(3, 11),
                                       name=f"single {number}")
                place(rng, packet, single_flip(rng, lane, position), where)
                bench.send(packet)
                number += 1
    bench.send(random_packet(rng, bench.ports, words=1, name="single one-word"))
    packet = random_packet(rng, bench.ports, words=1, name="single one-word flipped")
    place(rng, packet, single_flip(rng, 3, "data"), "first")
    bench.send(packet)
    await bench.run(f"{number + 1} single-bit errors")
    bench.finish()


@cocotb.test()
async def test_uncorrectable_errors(dut):
    """Double-bit, high-syndrome and side parity errors poison the packet on its last word."""
    bench = await start_bench(dut, 3, 20000, ready_level=0.7)
    rng = bench.rng
    number = 0

    def flip_sets(lane):
        data = [data_bit(lane, bit) for bit in rng.sample(range(LANE_W), 2)]
        mixed = [data_bit(lane, rng.randrange(LANE_W)), check_bit(lane, rng.randrange(8))]
        checks = [check_bit(lane, bit) for bit in rng.sample(range(8), 2)]
        return {"two data bits": data, "data and check bit": mixed, "two check bits": checks,
                "random double": double_flip(rng, lane),
                "syndrome above 71": high_syndrome_flip(rng, lane)}

    # Lane errors at each place in the packet, each followed by a clean packet
    for lane in range(LANES):
        for kind, flips in flip_sets(lane).items():
            for where in ("first", "middle", "last"):
                packet = random_packet(rng, bench.ports, words=rng.randrange(3, 11),
                                       name=f"lane {lane} {kind} {where}")
                place(rng, packet, flips, where)
                bench.send(packet)
                bench.send(random_packet(rng, bench.ports, name=f"clean after {number}"))
                number += 1

    # Side parity failures on the stamp, the error flag, the parity bit and a stamp bit
    # of a word that carries no stamp
    sides = (("stamp of the first word", "first", STAMP_LSB + rng.randrange(D["SIDE_STAMP_W"])),
             ("error flag of the last word", "last", ERROR_BIT),
             ("parity bit of a middle word", "middle", PARITY_BIT),
             ("stamp bit of a middle word", "middle", STAMP_LSB + rng.randrange(D["SIDE_STAMP_W"])))
    for kind, where, bit in sides:
        packet = random_packet(rng, bench.ports, words=rng.randrange(3, 11), name=f"side {kind}")
        place(rng, packet, [bit], where)
        bench.send(packet)
        bench.send(random_packet(rng, bench.ports, name=f"clean after side {kind}"))
        number += 1

    # One-word packets
    packet = random_packet(rng, bench.ports, words=1, name="one-word double")
    place(rng, packet, double_flip(rng, 2), "first")
    bench.send(packet)
    packet = random_packet(rng, bench.ports, words=1, name="one-word side")
    place(rng, packet, [PARITY_BIT], "first")
    bench.send(packet)
    await bench.run(f"{number + 2} uncorrectable words")
    bench.finish()


@cocotb.test()
async def test_mixed_lanes(dut):
    """A word with one correctable and one uncorrectable lane counts as uncorrectable only."""
    bench = await start_bench(dut, 4, 20000, ready_level=0.7)
    rng = bench.rng
    number = 0
    for single_lane in range(LANES):
        for double_lane in range(LANES):
            if single_lane == double_lane:
                continue
            for where in ("first", "middle", "last"):
                packet = random_packet(rng, bench.ports, words=rng.randrange(3, 11),
                                       name=f"single lane {single_lane} double lane "
                                            f"{double_lane} {where}")
                flips = single_flip(rng, single_lane, "data") + double_flip(rng, double_lane)
                index = place(rng, packet, flips, where)
                data, status, lanes = word_decode(packet.stored(index))
                if status != UNCORRECTABLE or lanes[single_lane] != CORRECTED:
                    bench.error(f"stimulus: {packet} word {index} decodes as {lanes}")
                bench.send(packet)
                bench.send(random_packet(rng, bench.ports, name=f"clean after {number}"))
                number += 1

    # A correctable lane in a word whose side parity fails
    packet = random_packet(rng, bench.ports, words=4, name="single lane with side parity")
    place(rng, packet, single_flip(rng, 1, "data") + [PARITY_BIT], "middle")
    bench.send(packet)

    # A one-word packet with both kinds of lane
    packet = random_packet(rng, bench.ports, words=1, name="one-word mixed")
    place(rng, packet, single_flip(rng, 0, 5) + double_flip(rng, 3), "first")
    bench.send(packet)
    await bench.run(f"{number + 2} words with a correctable and an uncorrectable lane")
    bench.finish()


@cocotb.test()
async def test_several_single_lanes(dut):
    """A word with single-bit errors in two or four lanes is one corrected word."""
    bench = await start_bench(dut, 5, 20000, ready_level=0.7)
    rng = bench.rng
    lane_sets = [(a, b) for a in range(LANES) for b in range(a + 1, LANES)] + [tuple(range(LANES))]
    for lanes in lane_sets:
        packet = random_packet(rng, bench.ports, words=rng.randrange(1, 11),
                               name=f"single lanes {lanes}")
        flips = []
        for lane in lanes:
            flips += single_flip(rng, lane, rng.choice(["data"] + list(range(D["CHECK_W"]))))
        place(rng, packet, flips, rng.choice(("first", "middle", "last")))
        bench.send(packet)
    await bench.run(f"{len(lane_sets)} words with several corrected lanes")
    bench.finish()


@cocotb.test()
async def test_stored_error_flag(dut):
    """A packet with the error flag in its stored side bits leaves with tuser and no ECC event."""
    bench = await start_bench(dut, 6, 20000, ready_level=0.7)
    rng = bench.rng
    for number in range(12):
        packet = random_packet(rng, bench.ports, words=1 if number < 3 else None,
                               name=f"errored {number}")
        packet.error = True
        bench.send(packet)
        bench.send(random_packet(rng, bench.ports, name=f"clean after errored {number}"))
    await bench.run("24 packets, half with a stored error flag")
    bench.finish()


@cocotb.test()
async def test_stuck_filler(dut):
    """Words dropped under the stuck-egress rule leave nothing, and a filler ends the packet."""
    bench = await start_bench(dut, 7, 20000, ready_level=0.7)
    rng = bench.rng
    for number in range(6):
        # Hold the port so that the credit runs out inside the stuck packet
        bench.accept_limit = bench.received
        bench.send(random_packet(rng, bench.ports, words=rng.randrange(8, D["MAX_WORDS"] + 1),
                                 name=f"ahead of stuck {number}"))
        stuck = random_packet(rng, bench.ports, words=D["MAX_WORDS"], name=f"stuck {number}")
        bench.send(stuck, stuck=True)
        await bench.advance(lambda: not bench.reads_due and all(
            command is None or command[1] is None for command in bench.commands))
        bench.log.info("%s: words from %s on dropped", stuck, stuck.dropped_from)
        if stuck.dropped_from is None:
            bench.error(f"stimulus: credit never ran out inside {stuck}")

        # Let the port move again, so one credit returns and the filler follows
        bench.accept_limit = None
        bench.send(random_packet(rng, bench.ports, name=f"clean after stuck {number}"))
        await bench.run(f"stuck packet {number} ended by a filler")
    bench.finish()


@cocotb.test()
async def test_random_errors(dut):
    """Random packets with random lane and side errors under random backpressure."""
    bench = await start_bench(dut, 8, 200000, ready_level=0.5)
    rng = bench.rng
    bench.gap_max = 2
    for number in range(400):
        packet = random_packet(rng, bench.ports, name=f"random {number}")
        packet.error = rng.random() < 0.05
        for index, word in enumerate(packet.words):
            if rng.random() > 0.15:
                continue
            flips = []
            for lane in rng.sample(range(LANES), rng.randrange(1, LANES + 1)):
                flips += rng.choice((single_flip(rng, lane, "data"),
                                     single_flip(rng, lane, rng.randrange(8)),
                                     double_flip(rng, lane)))
            if rng.random() < 0.1:
                flips.append(rng.choice((STAMP_LSB + rng.randrange(D["SIDE_STAMP_W"]),
                                         ERROR_BIT, PARITY_BIT)))
            word.flips = tuple(flips)
        bench.send(packet)
        if number % 100 == 99:
            bench.hold_link_cycles = rng.randrange(50, 400)
            await bench.run(f"random packets {number - 99} to {number}")
    bench.finish()


async def hold_port(bench, moved, label):
    """Send two packets that fit in the egress FIFO together, and let the port move
    only ``moved`` words of the first."""
    rng = bench.rng
    held = random_packet(rng, bench.ports, words=D["MAX_WORDS"], name=f"{label} held")
    bench.send(held)
    bench.send(random_packet(rng, bench.ports, words=rng.randrange(1, EG_CREDITS - D["MAX_WORDS"]),
                             name=f"{label} behind"))
    bench.accept_limit = bench.received + moved
    await bench.run(f"{label}: {moved} words of the held packet moved", words=bench.accept_limit)


async def reset_mid_packet(bench, what, reset, gapless):
    """Cut a packet at the port three ways, apply one reset alone each time, and send on."""
    rng = bench.rng
    for moved, label in ((0, "first word on offer"), (rng.randrange(1, D["MAX_WORDS"]), "inside"),
                         (1, "after the first word")):
        for number in range(4):
            bench.send(random_packet(rng, bench.ports, name=f"before {label} {number}"))
        await bench.run(f"traffic before the {what}, {label}")
        await hold_port(bench, moved, label)
        await reset()

        # Send at once after the reset, with the port always ready
        bench.ready_level = 1.0
        if gapless:
            bench.gap_max = 0
        for number in range(4):
            bench.send(random_packet(rng, bench.ports, name=f"after {label} {number}"))
        await bench.run(f"traffic after the {what}, {label}")
        bench.ready_level = 0.8
        if gapless:
            bench.gap_max = 3
    bench.finish()


@cocotb.test()
async def test_core_reset_mid_packet(dut):
    """A core reset alone ends a packet cut at the port with one filler and loses the rest."""
    bench = await start_bench(dut, 9, 40000, ready_level=0.8)
    await reset_mid_packet(bench, "core reset", bench.core_reset, gapless=True)


@cocotb.test()
async def test_link_reset_mid_packet(dut):
    """A link reset alone drops the rest of a packet cut at the port and keeps the others."""
    bench = await start_bench(dut, 10, 40000, ready_level=0.8)
    await reset_mid_packet(bench, "link reset", bench.link_reset, gapless=False)


@cocotb.test()
async def test_port_ignores_gang_poison(dut):
    """A port ignores the other lanes' poison and its lane number, errors and all."""
    bench = await start_bench(dut, 11, 60000, ready_level=0.6)
    rng = bench.rng
    bench.poison_noise = True
    for port_lane in range(GANG_LANES):
        bench.set_lane(None, port_lane)
        for number in range(40):
            packet = random_packet(rng, bench.ports, name=f"port lane {port_lane} {number}")
            packet.error = rng.random() < 0.1
            if rng.random() < 0.3:
                place(rng, packet, rng.choice((double_flip(rng, rng.randrange(LANES)),
                                               single_flip(rng, rng.randrange(LANES), "data"))),
                      rng.choice(("first", "middle", "last")))
            bench.send(packet)
        await bench.run(f"port with lane number {port_lane} and random gang poison")
    bench.finish()


@cocotb.test()
async def test_gang_pads(dut):
    """Every gang lane sends its share of each size with zero pads and one packet per lane."""
    bench = await start_bench(dut, 12, 60000, ready_level=0.7)
    rng = bench.rng
    for lane in range(GANG_LANES):
        bench.set_lane(lane)
        sizes = list(range(1, D["MAX_WORDS"] + 1)) * 3 + \
            [rng.randrange(1, D["MAX_WORDS"] + 1) for _ in range(20)]
        for number, words in enumerate(sizes):
            bench.send(random_gang_packet(rng, bench.ports, lane, words=words,
                                          name=f"lane {lane} pads {number}"))
        await bench.run(f"gang lane {lane}, {len(sizes)} clean packets")
    bench.finish()


@cocotb.test()
async def test_gang_error_combine(dut):
    """The last word of every lane carries the error of any lane, pads included."""
    bench = await start_bench(dut, 13, 80000, ready_level=0.7)
    rng = bench.rng
    cases = ("own word", "own pad", "other lane word", "other lane pad", "error flag",
             "other lane corrected", "own pad side parity", "own pad corrected")
    for lane in range(GANG_LANES):
        bench.set_lane(lane)

        # Lane 0 holds word 0 of every beat, so it never pads
        lane_cases = [case for case in cases if lane or "own pad" not in case]
        for case in lane_cases:
            for repeat in range(3):
                # Take a size whose pads sit where the case needs them
                own_pad = "own pad" in case
                other_pad = case == "other lane pad"
                while True:
                    words = rng.randrange(1, D["MAX_WORDS"] + 1)
                    packet = random_gang_packet(rng, bench.ports, lane, words=words,
                                                name=f"lane {lane} {case} {repeat}")
                    last_beat = (len(packet.words) - 1) * GANG_LANES
                    pad_lanes = [other for other in range(GANG_LANES)
                                 if other != lane and last_beat + other >= words]
                    own_data = len(packet.pads) < len(packet.words)
                    other_data = words > 1 or lane > 0
                    if (not own_pad or packet.pads) and (not other_pad or pad_lanes) and \
                            (case != "own word" or own_data) and \
                            (case != "other lane word" or other_data):
                        break
                count = len(packet.words)
                if case == "own word":
                    index = rng.choice([index for index in range(count)
                                        if index not in packet.pads])
                    packet.words[index].flips += tuple(double_flip(rng, rng.randrange(LANES)))
                elif case == "own pad":
                    packet.words[count - 1].flips += tuple(double_flip(rng, rng.randrange(LANES)))
                elif case == "own pad side parity":
                    packet.words[count - 1].flips += (PARITY_BIT,)
                elif case == "own pad corrected":
                    packet.words[count - 1].flips += tuple(single_flip(rng, rng.randrange(LANES),
                                                                       "data"))
                elif case == "other lane word":
                    other = rng.choice([other for other in range(GANG_LANES) if other != lane
                                        and other < words])
                    index = rng.randrange((words - 1 - other) // GANG_LANES + 1)
                    packet.slices[other][index] = Word(packet.slices[other][index].data,
                                                       double_flip(rng, rng.randrange(LANES)))
                elif case == "other lane pad":
                    other = rng.choice(pad_lanes)
                    packet.slices[other][count - 1] = Word(
                        packet.slices[other][count - 1].data, double_flip(rng, rng.randrange(LANES)))
                elif case == "other lane corrected":
                    other = rng.choice([other for other in range(GANG_LANES) if other != lane])
                    index = rng.randrange(count)
                    packet.slices[other][index] = Word(packet.slices[other][index].data,
                                                       single_flip(rng, rng.randrange(LANES), "data"))
                else:
                    packet.error = True
                bench.send(packet)
                bench.send(random_gang_packet(rng, bench.ports, lane,
                                              name=f"lane {lane} clean after {case} {repeat}"))
        await bench.run(f"gang lane {lane}, {len(lane_cases) * 3} errored packets")
        bench.log.info("gang lane %d: %d lane poisons seen on m_gang_poison", lane,
                       bench.poison_checked)
    bench.finish()


@cocotb.test()
async def test_gang_random_errors(dut):
    """Random gang packets with errors on any lane under random backpressure."""
    bench = await start_bench(dut, 14, 200000, ready_level=0.5)
    rng = bench.rng
    bench.gap_max = 2
    for block in range(8):
        lane = rng.randrange(GANG_LANES)
        bench.set_lane(lane)
        for number in range(60):
            packet = random_gang_packet(rng, bench.ports, lane,
                                        name=f"random lane {lane} {block * 60 + number}")
            packet.error = rng.random() < 0.05
            for slice_lane, words in enumerate(packet.slices):
                for index, word in enumerate(words):
                    if rng.random() > 0.1:
                        continue
                    flips = []
                    for code_lane in rng.sample(range(LANES), rng.randrange(1, LANES + 1)):
                        flips += rng.choice((single_flip(rng, code_lane, "data"),
                                             single_flip(rng, code_lane, rng.randrange(8)),
                                             double_flip(rng, code_lane)))
                    if rng.random() < 0.1:
                        flips.append(rng.choice((STAMP_LSB + rng.randrange(D["SIDE_STAMP_W"]),
                                                 ERROR_BIT, PARITY_BIT)))
                    words[index] = Word(word.data, flips)
            bench.send(packet)
        bench.hold_link_cycles = rng.randrange(50, 400)
        await bench.run(f"gang lane {lane}, random packets of block {block}")
    bench.finish()


@cocotb.test()
async def test_gang_stuck_filler(dut):
    """A gang lane ends a packet cut under the stuck-egress rule with a filler, as a port does."""
    bench = await start_bench(dut, 15, 40000, ready_level=0.7)
    rng = bench.rng
    beat_words = (GANG_LANES * 2 + 1, D["MAX_WORDS"])
    for number in range(8):
        lane = number % GANG_LANES
        bench.set_lane(lane)

        # Fill all but one entry of the held port, so the stuck packet runs out after a word
        bench.accept_limit = bench.received
        for ahead in range((EG_CREDITS - 1) // 3):
            bench.send(random_gang_packet(rng, bench.ports, lane,
                                          words=rng.randrange(beat_words[0], beat_words[1] + 1),
                                          name=f"lane {lane} ahead {number}.{ahead}"))
        for _ in range((EG_CREDITS - 1) % 3):
            bench.send(random_gang_packet(rng, bench.ports, lane, words=1,
                                          name=f"lane {lane} one-beat ahead {number}"))
        stuck = random_gang_packet(rng, bench.ports, lane,
                                   words=rng.randrange(beat_words[0], beat_words[1] + 1),
                                   name=f"lane {lane} stuck {number}")
        if rng.random() < 0.5:
            stuck.slices[rng.randrange(GANG_LANES)][0].flips += tuple(double_flip(rng, 0))
        bench.send(stuck, stuck=True)
        await bench.advance(lambda: not bench.reads_due and all(
            command is None or command[1] is None for command in bench.commands))
        bench.log.info("%s: words from %s on dropped", stuck, stuck.dropped_from)
        if stuck.dropped_from is None:
            bench.error(f"stimulus: credit never ran out inside {stuck}")

        bench.accept_limit = None
        bench.send(random_gang_packet(rng, bench.ports, lane,
                                      name=f"lane {lane} clean after stuck {number}"))
        await bench.run(f"gang lane {lane}, stuck packet {number} ended by a filler")
    bench.finish()


@cocotb.test()
async def test_source_stamp(dut):
    """Header words read while stamping is on carry their row, corrected words included."""
    bench = await start_bench(dut, 16, 200000, ready_level=0.6)
    rng = bench.rng
    bench.stamp_noise = True
    source_bit = D["HDR_SOURCE_LSB"] % LANE_W
    source_lane = D["HDR_SOURCE_LSB"] // LANE_W
    counts = {"stamped": 0, "unstamped": 0, "corrected": 0}
    for number in range(300):
        packet = random_packet(rng, bench.ports, name=f"stamp {number}")
        packet.source_stamp = rng.random() < 0.5
        counts["stamped" if packet.source_stamp else "unstamped"] += 1
        if rng.random() < 0.25:
            # Flip a bit of the source field or of its lane in the header word
            bit = source_bit + rng.randrange(D["HDR_SOURCE_W"]) if rng.random() < 0.5 \
                else rng.randrange(LANE_W)
            place(rng, packet, [data_bit(source_lane, bit)], "first")
            counts["corrected"] += 1
        bench.send(packet)
        if number % 100 == 99:
            await bench.run(f"source stamping, packets {number - 99} to {number}")
    bench.log.info("source stamping: %s", counts)

    # Cut a stamped packet under the stuck-egress rule, so a filler ends it
    bench.accept_limit = bench.received
    ahead = random_packet(rng, bench.ports, words=D["MAX_WORDS"], name="ahead of stuck stamped")
    ahead.source_stamp = True
    bench.send(ahead)
    stuck = random_packet(rng, bench.ports, words=D["MAX_WORDS"], name="stuck stamped")
    stuck.source_stamp = True
    bench.send(stuck, stuck=True)
    await bench.advance(lambda: not bench.reads_due and all(
        command is None or command[1] is None for command in bench.commands))
    if stuck.dropped_from is None:
        bench.error(f"stimulus: credit never ran out inside {stuck}")
    bench.accept_limit = None
    bench.send(random_packet(rng, bench.ports, name="clean after stuck stamped"))
    await bench.run("stamped packet ended by a filler")
    bench.finish()


@cocotb.test()
async def test_gang_source_stamp(dut):
    """Only lane 0 of an output gang stamps the header, and pads stay zero."""
    bench = await start_bench(dut, 17, 60000, ready_level=0.7)
    rng = bench.rng
    bench.stamp_noise = True
    for lane in range(GANG_LANES):
        bench.set_lane(lane)
        for number in range(30):
            packet = random_gang_packet(rng, bench.ports, lane, name=f"lane {lane} stamp {number}")
            packet.source_stamp = lane == 0 and rng.random() < 0.7
            bench.send(packet)
        await bench.run(f"gang lane {lane} with stamping on at random")
    bench.finish()


def residence_tally(values):
    """Count the residences reported by kind: exact, saturated by value below or above the
    age guard, and aged."""
    tally = {"exact": 0, "saturated below the guard": 0, "saturated above the guard": 0,
             "aged": 0}
    for residence, aged, _ in values:
        if aged:
            tally["aged"] += 1
        elif residence < RES_LIMIT:
            tally["exact"] += 1
        elif residence < GUARD_LIMIT:
            tally["saturated below the guard"] += 1
        else:
            tally["saturated above the guard"] += 1
    return tally


@cocotb.test()
async def test_residence_stamp(dut):
    """Stamped headers carry the residence after correction, saturated when aged or past 16 bits."""
    bench = await start_bench(dut, 18, 200000, ready_level=0.6)
    rng = bench.rng
    bench.stamp_noise = True
    res_lane = D["HDR_RES_LSB"] // LANE_W
    res_bit = D["HDR_RES_LSB"] % LANE_W
    flipped = 0
    for number in range(400):
        packet = random_packet(rng, bench.ports, name=f"residence {number}")
        packet.source_stamp = rng.random() < 0.3
        if rng.random() < 0.2:
            # Flip a bit of the residence field or of its lane in the header word
            bit = res_bit + rng.randrange(D["HDR_RES_W"]) if rng.random() < 0.5 \
                else rng.randrange(LANE_W)
            place(rng, packet, [data_bit(res_lane, bit)], "first")
            flipped += 1
        bench.send(packet)
        if number % 100 == 99:
            await bench.run(f"residence stamping, packets {number - 99} to {number}")

    # An aged packet reads all ones however young its stamp
    for number in range(8):
        packet = random_packet(rng, bench.ports, name=f"aged young {number}")
        packet.age = rng.randrange(200)
        packet.aged = True
        packet.residence_stamp = True
        bench.send(packet)
    await bench.run("aged packets with young stamps")
    tally = residence_tally(bench.residence_values)
    saturated = sum(1 for value in bench.header_stamps if value == SATURATED)
    bench.log.info("residences reported: %s", tally)
    bench.log.info("headers stamped: %d, %d of them saturated, %d with a flip in the field's "
                   "lane", len(bench.header_stamps), saturated, flipped)
    for kind, count in tally.items():
        if count < 5:
            bench.error(f"stimulus: only {count} residences of kind {kind}")
    if saturated < 20 or len(bench.header_stamps) - saturated < 20:
        bench.error(f"stimulus: {len(bench.header_stamps)} stamped headers with {saturated} "
                    f"saturated")
    bench.finish()


@cocotb.test()
async def test_gang_residence_stamp(dut):
    """Only lane 0 of an output gang writes the residence into the header."""
    bench = await start_bench(dut, 19, 80000, ready_level=0.7)
    rng = bench.rng
    for lane in range(GANG_LANES):
        bench.set_lane(lane)
        stamped = len(bench.header_stamps)
        for number in range(40):
            packet = random_gang_packet(rng, bench.ports, lane,
                                        name=f"lane {lane} residence {number}")
            packet.residence_stamp = rng.random() < 0.8
            bench.send(packet)
        await bench.run(f"gang lane {lane} with residence stamping")
        stamped = len(bench.header_stamps) - stamped
        bench.log.info("gang lane %d: %d headers stamped", lane, stamped)
        if (stamped == 0) != (lane != 0):
            bench.error(f"gang lane {lane}: {stamped} headers stamped")
    bench.finish()


# Congestion marking

MARK_LANE = MARK_BIT // LANE_W


def set_sender_mark(packet, value):
    """Give the header word the mark bit that the sending adapter put there."""
    words = packet.slices[0] if packet.slices is not None else packet.words
    header_word = words[0]
    data = (header_word.data & ~(1 << MARK_BIT)) | (int(value) << MARK_BIT)
    words[0] = Word(data, header_word.flips)


def mark_flips(rng, kind):
    """Flips of the header word that put the mark bit's lane or the side bits in error."""
    if kind == "mark bit corrected":
        return [data_bit(MARK_LANE, MARK_BIT % LANE_W)]
    if kind == "lane corrected":
        return single_flip(rng, MARK_LANE, "data")
    if kind == "mark bit uncorrectable":
        other = rng.choice([bit for bit in range(LANE_W) if bit != MARK_BIT % LANE_W])
        return [data_bit(MARK_LANE, MARK_BIT % LANE_W), data_bit(MARK_LANE, other)]
    if kind == "side parity":
        return [STAMP_LSB + rng.randrange(D["SIDE_STAMP_W"])]
    return []


FLIP_KINDS = ("none", "mark bit corrected", "lane corrected", "mark bit uncorrectable",
              "side parity")


@cocotb.test()
async def test_mark_header(dut):
    """The header leaves with the sender's mark bit OR the crosspoint's, after correction."""
    bench = await start_bench(dut, 20, 200000, ready_level=0.6)
    rng = bench.rng
    bench.stamp_noise = True
    tally = {}
    for number in range(400):
        packet = random_packet(rng, bench.ports, words=1 if number % 8 == 0 else None,
                               name=f"mark {number}")
        packet.congested = rng.random() < 0.5
        sender = rng.random() < 0.5
        set_sender_mark(packet, sender)
        packet.source_stamp = rng.random() < 0.4
        kind = FLIP_KINDS[0] if rng.random() < 0.6 else rng.choice(FLIP_KINDS[1:])
        packet.words[0].flips += tuple(mark_flips(rng, kind))
        key = (int(sender), int(packet.congested), kind)
        tally[key] = tally.get(key, 0) + 1
        bench.send(packet)
        if number % 100 == 99:
            await bench.run(f"marking, packets {number - 99} to {number}")
    bench.log.info("marking: (sender bit, crosspoint mark, header flips) counts %s",
                   sorted(tally.items()))
    for sender in (0, 1):
        for congested in (0, 1):
            count = sum(value for key, value in tally.items() if key[:2] == (sender, congested))
            if count < 50:
                bench.error(f"stimulus: {count} packets with sender bit {sender} and mark "
                            f"{congested}")
    bench.log.info("marking: %d headers marked, %d marks reported", bench.model.marked,
                   bench.congested_seen)
    if bench.congested_seen != bench.model.marked:
        bench.error(f"{bench.congested_seen} marks reported, {bench.model.marked} expected")

    # Cut a marked packet under the stuck-egress rule, which still reports its mark
    bench.accept_limit = bench.received
    ahead = random_packet(rng, bench.ports, words=D["MAX_WORDS"], name="ahead of stuck marked")
    bench.send(ahead)
    stuck = random_packet(rng, bench.ports, words=D["MAX_WORDS"], name="stuck marked")
    stuck.congested = True
    set_sender_mark(stuck, 0)
    bench.send(stuck, stuck=True)
    await bench.advance(lambda: not bench.reads_due and all(
        command is None or command[1] is None for command in bench.commands))
    if stuck.dropped_from is None:
        bench.error(f"stimulus: credit never ran out inside {stuck}")
    bench.accept_limit = None
    bench.send(random_packet(rng, bench.ports, name="clean after stuck marked"))
    await bench.run("marked packet ended by a filler")
    bench.finish()


@cocotb.test()
async def test_mark_port_lanes(dut):
    """A port marks its headers whatever its lane number, and ignores the gang poison."""
    bench = await start_bench(dut, 21, 80000, ready_level=0.7)
    rng = bench.rng
    bench.poison_noise = True
    for port_lane in range(GANG_LANES):
        bench.set_lane(None, port_lane)
        marked = bench.model.marked
        for number in range(40):
            packet = random_packet(rng, bench.ports, name=f"port lane {port_lane} mark {number}")
            packet.congested = rng.random() < 0.6
            set_sender_mark(packet, rng.random() < 0.3)
            bench.send(packet)
        await bench.run(f"port with lane number {port_lane}, marked packets")
        bench.log.info("port lane %d: %d headers marked", port_lane, bench.model.marked - marked)
    bench.finish()


@cocotb.test()
async def test_mark_gang(dut):
    """Only lane 0 of an output gang sets the mark bit and reports the mark."""
    bench = await start_bench(dut, 22, 80000, ready_level=0.7)
    rng = bench.rng
    bench.stamp_noise = True
    for lane in range(GANG_LANES):
        bench.set_lane(lane)
        marked = bench.model.marked
        reported = bench.congested_seen
        # A member's first word carries the side bit here only to show that it is ignored
        for number in range(40):
            packet = random_gang_packet(rng, bench.ports, lane, name=f"lane {lane} mark {number}")
            packet.congested = rng.random() < 0.6
            set_sender_mark(packet, rng.random() < 0.3)
            packet.source_stamp = lane == 0 and rng.random() < 0.5
            packet.residence_stamp = rng.random() < 0.5
            if rng.random() < 0.2:
                packet.words[0].flips += tuple(mark_flips(rng, "mark bit corrected"))
            bench.send(packet)
        await bench.run(f"gang lane {lane}, marked packets")
        marked = bench.model.marked - marked
        reported = bench.congested_seen - reported
        bench.log.info("gang lane %d: %d headers marked, %d marks reported", lane, marked,
                       reported)
        if (marked == 0) != (lane != 0) or reported != marked:
            bench.error(f"gang lane {lane}: {marked} headers marked and {reported} reported")
    bench.finish()


@cocotb.test()
async def test_age_tick(dut):
    """The age tick pulses once after each toggle of the time base bit, never after a reset."""
    bench = await start_bench(dut, 20, 20000, ready_level=0.8)
    rng = bench.rng

    def traffic(label, count):
        for number in range(count):
            bench.send(random_packet(rng, bench.ports, name=f"{label} {number}"))

    # Send traffic from the first cycle after the reset
    traffic("after reset", 20)
    await bench.run("traffic from the first cycle after the reset")

    # Send traffic across a rising and a falling toggle of the age bit
    for toggle in (TICK_PERIOD, 2 * TICK_PERIOD):
        bench.load_time(toggle - 40)
        traffic(f"across {toggle:#x}", 30)
        await bench.run(f"traffic across the toggle at {toggle:#x}")

    # Reset the core alone, which restarts the time base at zero
    await bench.core_reset()
    traffic("after core reset", 20)
    await bench.run("traffic from the first cycle after the core reset")
    expected = [TICK_PERIOD + 1, 2 * TICK_PERIOD + 1]
    bench.log.info("age ticks at counts %s, expected %s", bench.age_ticks, expected)
    if bench.age_ticks != expected:
        bench.error(f"age ticks at counts {bench.age_ticks}, expected {expected}")
    bench.finish()
