"""Residence stamp timing at the ports and its check against the model."""

from collections import Counter, deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from fabric_env import CORE_PERIOD_PS, LINK_PERIOD_PS
from gang import LANES
from mcq_regs import regs
from model import (EARLIER_WORDS, RES_SATURATED, UNCERTAINTY_LINK_CYCLES, ResidenceTiming,
                   build_packet, copy_residence, ident_of, residence_fits, residence_of,
                   residence_offset, residence_range, with_residence)
from stats_model import stat_address

EVENTS_FILE = "testbench_events.txt"

# A header reaches the ingress check no earlier than its first word in (lane 0
# at an input gang) and within the cut-through target of the last lane's first
# word, and a commit may still apply up to 8 core cycles after its write.
DECISION_BOUND_PS = 30 * CORE_PERIOD_PS
COMMIT_WINDOW_PS = 8 * CORE_PERIOD_PS


class ResidenceMonitor:
    """Times every copy from its first word in to its first word out, with its egress wait.

    The egress wait counts back from the link cycle before the first word
    moves, over every cycle with tvalid high, up to a cycle with tvalid low or
    to the move of the 17th earlier word, neither counted.
    """

    def __init__(self, env):
        self.env = env
        self.ports = env.num_ports
        self.first_in = {}
        self.first_out = {}
        self.cycle = 0
        self.valid = 0
        self.last_low = [0] * self.ports
        self.moves = [deque(maxlen=EARLIER_WORDS + 1) for _ in range(self.ports)]
        self.out_open = [False] * self.ports
        self.fresh = set(range(self.ports))
        self.timed = 0
        self_check()
        env.residence = self
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()
        self.env.residence = None

    def port_to_port(self, packet, port):
        """Core cycles from first word in to first word out, 0 if either was not seen."""
        start = self.first_in.get(packet.ident)
        end = self.first_out.get((packet.ident, port))
        return 0.0 if start is None or end is None else (end - start) / CORE_PERIOD_PS

    # Called by the environment for the first word of every lane packet
    def first_word_in(self, port, packet):
        packet.lane_in[port] = round(get_sim_time("ps"))
        if len(packet.lane_in) == (LANES if packet.src_gang else 1):
            self.first_in[packet.ident] = max(packet.lane_in.values())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.link_clk)
        while True:
            await edge
            self.cycle += 1
            if self.env.in_reset:
                self.out_open = [False] * self.ports
                self.fresh = set(range(self.ports))
                self.valid = 0
                for moves in self.moves:
                    moves.clear()
                continue
            valid = int(dut.m_axis_tvalid.value)
            rising = valid & ~self.valid
            self.valid = valid
            port = 0
            while rising:
                if rising & 1:
                    self.last_low[port] = self.cycle - 1
                rising >>= 1
                port += 1
            moved = valid & int(dut.m_axis_tready.value)
            if moved:
                self._departures(moved, int(dut.m_axis_tlast.value))

    def _departures(self, moved, last):
        dut = self.env.dut
        now = None
        for port in range(self.ports):
            if not (moved >> port) & 1:
                continue
            if not self.out_open[port] and not self.env.is_member(port):
                word = int(getattr(dut, f"m_axis_p{port}_tdata").value)
                now = round(get_sim_time("ps")) if now is None else now
                self._first_out(port, ident_of(word), now)
            self.out_open[port] = not (last >> port) & 1
            self.moves[port].append(self.cycle)
            self.fresh.discard(port)

    def _first_out(self, port, ident, now):
        packet = self.env.scoreboard.packets.get(ident)
        start = self.first_in.get(ident)
        if packet is None or start is None:
            return
        self.first_out[(ident, port)] = now
        stop = self.last_low[port]
        earlier = self.moves[port]
        if len(earlier) > EARLIER_WORDS:
            stop = max(stop, earlier[0])
        wait = self.cycle - 1 - stop

        # The first packet of a port after a reset may take one link cycle more
        core, link = residence_offset(packet, self.env.is_ganged(port))
        offset = core * CORE_PERIOD_PS + link * LINK_PERIOD_PS
        allowance = (wait + UNCERTAINTY_LINK_CYCLES + (port in self.fresh)) * LINK_PERIOD_PS
        packet.residence_timing[port] = ResidenceTiming(now - start - offset, allowance,
                                                        CORE_PERIOD_PS)
        self.timed += 1


def decisions_between(timeline, low, high):
    """Settings that a header check between low and high (ps) may have used.

    timeline lists (write start, write end, setting), the first entry the
    setting in force before any commit of the test.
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


def check_residence(env, monitor, timeline=None):
    """Hold every delivered copy to the residence rules, and return what was seen.

    Without a timeline each packet has the decision that the model froze when
    its adapter sent it. With one, the decision comes from the commits around
    its header check. A packet is stamped in every copy or in none, so the
    verdicts that its copies allow must meet.
    """
    counts = Counter()
    margins = []
    slack = []
    for packet in env.scoreboard.packets.values():
        if not packet.residence_seen:
            continue
        sent = residence_of(packet.words[0])
        if timeline is not None:
            start = monitor.first_in.get(packet.ident)
            if start is None:
                env.error(f"residence: packet {packet.ident} never seen whole at input "
                          f"{packet.src}")
                continue
            allowed = decisions_between(timeline, packet.lane_in[packet.src],
                                        start + DECISION_BOUND_PS)
        else:
            allowed = {True, False} if packet.residence is None else {packet.residence}
        verdicts = set(allowed)
        where = f"residence: packet {packet.ident} from input {packet.src} class {packet.cls}"
        for port, value in sorted(packet.residence_seen.items()):
            counts["copies"] += 1
            timing = packet.residence_timing.get(port)
            fits = timing is not None and residence_fits(value, timing)
            copy = set()
            if value == sent:
                copy.add(False)
            if fits:
                copy.add(True)
            if timing is None and True in allowed:
                env.error(f"{where} at output {port} was not timed at the ports")
                continue
            if not copy & allowed:
                shown = (f", port to port less offset {timing.base / timing.core:.2f} core "
                         f"cycles with an allowance of {timing.allowance / timing.core:.2f}"
                         if timing else "")
                env.error(f"{where} at output {port}: field {value:#06x} sent as {sent:#06x}"
                          f"{shown}, allowed {sorted(allowed)}")
                continue
            verdicts &= copy
            if not fits or value == sent:
                continue
            counts["stamped"] += 1
            if value == RES_SATURATED:
                counts["saturated"] += 1
            else:
                margins.append((timing.base - value * timing.core) / timing.core)
                slack.append((timing.base - value * timing.core - timing.allowance) / timing.core)
        if not verdicts and len(packet.residence_seen) > 1:
            env.error(f"{where}: copies at {sorted(packet.residence_seen)} read "
                      f"{[hex(value) for value in packet.residence_seen.values()]}, stamped in "
                      f"some and left as sent in others")
        if len(allowed) > 1:
            counts["either"] += 1
    env.log.info("residence: %d copies, %d stamped, %d of them saturated, %d packets free to go "
                 "either way", counts["copies"], counts["stamped"], counts["saturated"],
                 counts["either"])
    if margins:
        env.log.info("residence: port to port less offset less residence from %.2f to %.2f "
                     "core cycles, the closest %.2f core cycles inside the allowance",
                     min(margins), max(margins), -max(slack))
    return counts


async def read_max_res(env, port):
    """Read MAX_RES of one output and compare it with the copies since the last read."""
    bounds = env.stats.residence_bounds(list(env.scoreboard.packets.values()), port)
    read_at = env.cycle
    seen = await env.read_reg(stat_address(port, regs.REG_STAT_MAX_RES_OFFSET))
    env.stats.res_read_at[port] = read_at
    if bounds is None:
        env.error(f"residence: MAX_RES of output {port} read with copies the model cannot bound")
    elif not bounds[0] <= seen <= bounds[1]:
        env.error(f"residence: MAX_RES of output {port} reads {seen:#06x}, expected "
                  f"{bounds[0]:#06x} to {bounds[1]:#06x}")
    env.log.info("residence: MAX_RES of output %d reads %#06x, model %s", port, seen,
                 "unbounded" if bounds is None else f"{bounds[0]:#06x} to {bounds[1]:#06x}")
    return seen


def record_events(counts, commits=0):
    """Count the stamped and saturated headers and the commits under traffic for coverage."""
    with open(EVENTS_FILE, "a") as handle:
        handle.write(f"tb_residence_stamped {counts['stamped']}\n")
        handle.write(f"tb_residence_saturated {counts['saturated']}\n")
        handle.write(f"tb_residence_commit {commits}\n")


class _Bench:
    """Just enough of the environment to run the residence check outside the simulator."""

    def __init__(self, packets):
        self.scoreboard = type("Board", (), {"packets": {p.ident: p for p in packets}})()
        self.errors = []
        self.log = type("Log", (), {"info": staticmethod(lambda *args: None)})()

    def error(self, text):
        self.errors.append(text)


def self_check():
    """Check the residence rules on worked cases."""
    import random
    core = 2222

    # Check both sides of the bound, and saturation
    assert residence_fits(20, ResidenceTiming(20 * core, 0, core))
    assert not residence_fits(21, ResidenceTiming(20 * core, 0, core))
    assert residence_fits(20, ResidenceTiming(20 * core + 500, 500, core))
    assert not residence_fits(20, ResidenceTiming(20 * core + 501, 500, core))
    assert residence_fits(RES_SATURATED, ResidenceTiming(RES_SATURATED * core, 0, core))
    assert not residence_fits(RES_SATURATED, ResidenceTiming(RES_SATURATED * core - 1, 0, core))
    assert not residence_fits(RES_SATURATED - 1, ResidenceTiming(70000 * core, 9000, core))
    assert residence_range(ResidenceTiming(100 * core, 10 * core, core)) == (90, 100)
    assert residence_range(ResidenceTiming(100 * core + 1, 10 * core, core)) == (91, 100)
    assert residence_range(ResidenceTiming(70000 * core, 10 * core, core)) == (RES_SATURATED,
                                                                              RES_SATURATED)

    # Check the offset of a one-word packet between two ports and of a gang packet
    packet = build_packet(random.Random(7), 1, 0, 0b11, 0, 32)
    assert residence_offset(packet, False) == (9, 3)
    packet.length = 128
    assert residence_offset(packet, False) == (10, 3) and residence_offset(packet, True) == (9, 3)
    packet.length = 160
    assert residence_offset(packet, True) == (10, 3)
    packet.src_gang = True
    assert residence_offset(packet, False) == (11, 3)
    packet.src_gang = False

    # Check that MAX_RES takes a stamped copy exactly and an unstamped one as a range
    timing = ResidenceTiming(40 * core, 5 * core, core)
    packet.residence = True
    packet.residence_timing = {0: timing, 1: timing}
    packet.residence_seen = {0: 38, 1: 0}
    assert copy_residence(packet, 0) == (38, 38)
    assert copy_residence(packet, 1) == (35, 40)

    # Check that a multicast packet stamped at one output and not at the other fails
    packet.residence = None
    packet.words[0] = with_residence(packet.words[0], 0x1234)
    packet.residence_seen = {0: 38, 1: 0x1234}
    bench = _Bench([packet])
    check_residence(bench, None)
    assert any("stamped in some" in text for text in bench.errors), bench.errors
    packet.residence_seen = {0: 0x1234, 1: 0x1234}
    bench = _Bench([packet])
    check_residence(bench, None)
    assert not bench.errors, bench.errors
