# Crosspoint and column reader residence tests

import random
import time

import cocotb
from cocotb.triggers import FallingEdge, Timer
from cocotb.utils import get_sim_time

from colread_model import SATURATED, TIME_MASK, header, stamp_residence
from unit_bench import CORE_PERIOD_PS, CheckError, get
from unit_defs import D, encode_word

TIME_W = D["TIME_W"]
RES_LIMIT = 1 << D["HDR_RES_W"]
TICK_PERIOD = 1 << D["AGE_BIT"]
EG_CREDITS = D["EG_FIFO_DEPTH"]

# Core cycles from a toggle of the time base bit to the age tick at the crosspoint, and the
# distance every write and read command keeps from a tick, so that the few cycles of the
# tick's delay never decide a case
TICK_DELAY = 2
TICK_MARGIN = 64

# Core cycles every event must have settled in after the last egress word
SETTLE = 40


class HeldPacket:
    def __init__(self, name, data, stamped):
        self.name = name
        self.data = data
        self.stamped = stamped
        self.stamp = None
        self.write_time = None
        self.command_time = None

    def __repr__(self):
        return f"packet {self.name} ({len(self.data)} words)"


class ResidenceBench:
    """Row writer, column stand-in and egress sink around one crosspoint and its reader.

    Time is counted in core cycles from the release of the core reset, which is the value of
    the ingress and column reader time base. Only the short phases step cycle by cycle, so a
    hold of millions of cycles passes inside the simulator.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.errors = []
        self.release_ps = 0
        self.packets = []
        self.credits = EG_CREDITS
        self.egress = []
        self.received = 0
        self.residences = []
        self.residences_seen = 0
        self.pushes = 0
        self.sink_running = False

    def error(self, text):
        message = f"core cycle {self.now()}: {text}"
        self.errors.append(message)
        self.log.error(message)
        if len(self.errors) >= 20:
            raise CheckError("too many errors, first: " + self.errors[0])

    def finish(self):
        if self.errors:
            raise CheckError(f"{len(self.errors)} errors, first: {self.errors[0]}")
        self.log.info("passed at core cycle %d", self.now())

    def now(self):
        return (round(get_sim_time("ps")) - self.release_ps) // CORE_PERIOD_PS

    def drive_idle(self):
        dut = self.dut
        dut.s_row_valid.value = 0
        dut.s_row_first.value = 0
        dut.s_row_last.value = 0
        dut.s_row_data.value = 0
        dut.s_row_words.value = 0
        dut.s_row_units.value = 0
        dut.s_row_stamp.value = 0
        dut.s_row_stamped.value = 0
        dut.s_cmd_valid.value = 0
        dut.s_cmd_first.value = 0
        dut.s_cmd_last.value = 0
        dut.s_cmd_words.value = 0

    # Assert both resets, release the link side and then the core four cycles later
    async def reset(self):
        dut = self.dut
        self.drive_idle()
        dut.m_axis_tready.value = 0
        dut.link_run.value = 1
        dut.core_rst.value = 1
        dut.link_rst.value = 1
        for _ in range(8):
            await FallingEdge(dut.core_clk)
        await FallingEdge(dut.link_clk)
        dut.link_rst.value = 0
        for _ in range(4):
            await FallingEdge(dut.core_clk)
        await FallingEdge(dut.core_clk)
        dut.core_rst.value = 0
        self.release_ps = round(get_sim_time("ps"))
        self.log.info("core reset released, time base at 0")

    # One core cycle: sample the outputs of the cycle that ends, then drive the next
    async def step(self):
        await FallingEdge(self.dut.core_clk)
        dut = self.dut
        self.pushes += get(dut.m_push_valid)
        self.credits += get(dut.m_eg_credit_return)
        if self.credits > EG_CREDITS:
            self.error(f"egress credits {self.credits} of {EG_CREDITS}")
        if get(dut.m_evt_res_valid):
            seen = get(dut.m_evt_res_time)
            if self.residences_seen >= len(self.residences):
                self.error(f"residence {seen:#06x} with no first word read")
            else:
                packet = self.residences[self.residences_seen]
                self.residences_seen += 1
                expected = self.expected_residence(packet)
                if seen != expected:
                    self.error(f"residence {seen:#06x} of {packet}, expected {expected:#06x}")

    # Let the clocks run with every input idle, the Python side asleep
    async def hold_until(self, target):
        cycles = target - self.now()
        if cycles < 2:
            self.error(f"stimulus: hold to cycle {target} from cycle {self.now()}")
            return
        self.drive_idle()
        self.log.info("holding %d core cycles, to cycle %d", cycles, target)
        started = time.monotonic()
        self.dut.link_run.value = 0
        await Timer((cycles - 1) * CORE_PERIOD_PS + CORE_PERIOD_PS // 4, unit="ps")
        self.dut.link_run.value = 1
        await FallingEdge(self.dut.core_clk)
        self.log.info("hold done at cycle %d after %.1f s", self.now(), time.monotonic() - started)

    def away_from_ticks(self, cycle, what):
        offset = (cycle - TICK_DELAY) % TICK_PERIOD
        near = offset < TICK_MARGIN and cycle >= TICK_PERIOD or TICK_PERIOD - offset < TICK_MARGIN
        if near:
            self.error(f"stimulus: {what} at cycle {cycle} within {TICK_MARGIN} of an age tick")

    # Write a one-class packet at the current cycle, stamped with the time base
    async def write(self, name, words, stamped):
        rng = self.rng
        length = 32 if words == 1 else rng.randrange(32 * (words - 1) + 4, 32 * words + 1, 4)
        first = (rng.getrandbits(D["WORD_W"]) & ~((1 << 64) - 1)) | header(length, 0)
        data = [first] + [rng.getrandbits(D["WORD_W"]) for _ in range(words - 1)]
        packet = HeldPacket(name, data, stamped)
        packet.write_time = self.now()
        packet.stamp = packet.write_time & TIME_MASK
        self.away_from_ticks(packet.write_time, f"write of {packet}")
        dut = self.dut
        for index, value in enumerate(data):
            dut.s_row_valid.value = 1
            dut.s_row_first.value = int(index == 0)
            dut.s_row_last.value = int(index == words - 1)
            dut.s_row_data.value = encode_word(value)
            dut.s_row_words.value = words
            dut.s_row_units.value = length // 4
            dut.s_row_stamp.value = packet.stamp if index == 0 else 0
            dut.s_row_stamped.value = int(stamped) if index == 0 else 0
            await self.step()
        self.drive_idle()
        pushes = self.pushes
        for _ in range(8):
            await self.step()
        if self.pushes != pushes + 1:
            self.error(f"{self.pushes - pushes} pushes for {packet}, expected 1")
        self.packets.append(packet)
        self.egress.extend((value, index == words - 1, packet) for index, value in enumerate(data))
        self.log.info("wrote %s at cycle %d, %s", packet, packet.write_time,
                      "stamped" if stamped else "not stamped")
        return packet

    # Ticks of the age guard between a write and the first word's read command
    @staticmethod
    def ticks_held(packet):
        first = (packet.write_time - TICK_DELAY) // TICK_PERIOD
        last = (packet.command_time - TICK_DELAY) // TICK_PERIOD
        return last - first

    def residence24(self, packet):
        return (packet.command_time - packet.stamp) & TIME_MASK

    def expected_residence(self, packet):
        value = self.residence24(packet)
        if self.ticks_held(packet) >= 2 or value >= RES_LIMIT:
            return SATURATED
        return value

    # Read every packet held, word by word as egress credit allows
    async def read_all(self):
        dut = self.dut
        self.sink_running = True
        cocotb.start_soon(self.sink())
        for packet in self.packets:
            for index in range(len(packet.data)):
                while self.credits == 0:
                    self.drive_idle()
                    await self.step()
                if index == 0:
                    packet.command_time = self.now()
                    self.away_from_ticks(packet.command_time, f"read of {packet}")
                    self.residences.append(packet)
                    expected = self.expected_residence(packet)
                    self.log.info(
                        "read %s at cycle %d: 24-bit residence %d, %d ticks held, expected %#06x",
                        packet, packet.command_time, self.residence24(packet),
                        self.ticks_held(packet), expected)
                    if packet.stamped:
                        place = next(place for place, entry in enumerate(self.egress)
                                     if entry[2] is packet)
                        value, last, _ = self.egress[place]
                        self.egress[place] = (stamp_residence(value, expected), last, packet)
                dut.s_cmd_valid.value = 1
                dut.s_cmd_first.value = int(index == 0)
                dut.s_cmd_last.value = int(index == len(packet.data) - 1)
                dut.s_cmd_words.value = len(packet.data)
                self.credits -= 1
                await self.step()
        self.drive_idle()
        for _ in range(4000):
            await self.step()
            if self.received == len(self.egress) and self.credits == EG_CREDITS:
                break
        for _ in range(SETTLE):
            await self.step()
        self.sink_running = False
        if self.received != len(self.egress):
            self.error(f"{self.received} of {len(self.egress)} egress words out")
        if self.residences_seen != len(self.residences):
            self.error(f"{self.residences_seen} of {len(self.residences)} residences reported")
        if self.credits != EG_CREDITS:
            self.error(f"{EG_CREDITS - self.credits} egress credits not returned")

    # Take the egress words, with tready low at random
    async def sink(self):
        dut = self.dut
        while self.sink_running:
            await FallingEdge(dut.link_clk)
            ready = int(self.rng.random() < 0.7)
            dut.m_axis_tready.value = ready
            if get(dut.m_axis_tvalid) and ready:
                data, last, user = (get(dut.m_axis_tdata), get(dut.m_axis_tlast),
                                    get(dut.m_axis_tuser))
                if self.received >= len(self.egress):
                    self.error(f"egress word {data:#x} with none expected")
                else:
                    expected, expected_last, packet = self.egress[self.received]
                    self.received += 1
                    if (data, last, user) != (expected, int(expected_last), 0):
                        self.error(f"egress word of {packet}: data {data:#x} last {last} user "
                                   f"{user}, expected data {expected:#x} last {int(expected_last)}")
                    elif last:
                        self.log.info("%s out whole", packet)
        dut.m_axis_tready.value = 0


@cocotb.test()
async def test_hold_past_wrap(dut):
    """A packet held past 2^24 cycles reads all ones, and younger packets behind it are exact."""
    bench = ResidenceBench(dut, cocotb.RANDOM_SEED + 30)
    await bench.reset()
    release = (1 << TIME_W) + 20000
    for _ in range(20):
        await bench.step()

    # The oldest packets are held across every tick, so their 24-bit residence wraps to
    # about 20,000
    await bench.write("held past the wrap", 3, stamped=True)
    await bench.write("held past the wrap, not stamped", 2, stamped=False)

    # Held across one tick only, with a 24-bit residence above 2^22
    await bench.hold_until(3 * TICK_PERIOD + 5000)
    await bench.write("held across one tick", 1, stamped=True)

    # Residences of about 100,000 and 60,000 cycles, and a young one
    await bench.hold_until(release - 100000)
    await bench.write("100,000 cycles", 2, stamped=True)
    await bench.hold_until(release - 60000)
    await bench.write("60,000 cycles", 5, stamped=True)
    await bench.hold_until(release - 3000)
    await bench.write("young", 4, stamped=True)
    await bench.hold_until(release)

    await bench.read_all()
    kinds = [(packet.name, bench.expected_residence(packet)) for packet in bench.packets]
    bench.log.info("residences: %s", ", ".join(f"{name} {value:#06x}" for name, value in kinds))
    bench.finish()
