"""Congestion mark decisions placed in core cycles from the port times."""

import math
from collections import Counter, defaultdict
from typing import NamedTuple

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from fabric_env import CORE_PERIOD_PS, LINK_PERIOD_PS
from gang import LANES, beats_of
from marking import SIXTEENTHS, decode_col_mark, encode_col_mark, mark_decision, mark_of
from mcq_regs import regs
from model import RES_SATURATED, ident_of, residence_of, residence_range
from scoreboard import DELIVERED
from stats_model import stat_address

# Core cycles of the write window: the pop is 2 core cycles after the first core
# edge that follows the accepting link edge, and a word counts at read commands
# from 7 core cycles after its pop. A read command from the fifth core cycle
# after the one in which a COL_MARK commit completes takes the new setting.
POP_DELAY = 2
GANG_POP_DELAY = POP_DELAY + 1
COUNT_DELAY = 7
COMMIT_DELAY = 5

# A synchronizer may resolve one core cycle late, so a word placed against a
# compare from the port times gets a margin of one core cycle each side. The
# lanes of an input gang get one more, because a beat pops with its latest lane.
MARGIN = 1
GANG_MARGIN = 2

# Uncertain share above which a test is taken to check nothing
UNCERTAIN_LIMIT = 0.2


class Copy(NamedTuple):
    """One copy's mark decision as the port times allow it."""
    ident: int
    src: int
    out: int
    cls: int
    held: tuple
    compare: tuple
    region: int
    options: frozenset
    seen: object
    sent: int


class MarkingWindow:
    """Follows every accepted word, every COL_MARK commit and every delivered header.

    Each copy is judged after the run, from the pop cycles of the words in its
    deciding crosspoint, the compare cycle that its residence field gives and
    the settings that its column may have used then.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.ports = env.num_ports
        self.core_zero = None
        self.headers = {}
        self.open = [False] * self.ports
        self.current = [None] * self.ports
        self.lane_packets = [[] for _ in range(self.ports)]
        self.gang_seen = {}
        self.gang_count = [0] * self.ports
        self.gang_epoch = defaultdict(int)
        self.shadow = [0] * self.ports
        self.timeline = {column: [(None, 0)] for column in range(self.ports)}
        self.commits = []
        self.copies = []
        self.outside_exact = 0
        self.counts = Counter()
        self._hook_scoreboard()
        self.tasks = [cocotb.start_soon(self._core_loop()), cocotb.start_soon(self._link_loop())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    # Core cycle n starts at the n-th core rising edge after the reference edge
    def core_cycle_at(self, time_ps):
        return (time_ps - self.core_zero) // CORE_PERIOD_PS

    def core_edge_after(self, time_ps):
        return (time_ps - self.core_zero) // CORE_PERIOD_PS + 1

    def now_cycle(self):
        return self.core_cycle_at(round(get_sim_time("ps")))

    # Record every delivered header before the scoreboard compares it
    def _hook_scoreboard(self):
        board = self.env.scoreboard
        original = board.egress

        def egress(port, frame, cycle):
            words = list(frame.tdata)
            packet = board.packets.get(ident_of(words[0])) if words else None
            if packet is not None:
                self.headers[(packet.ident, port)] = words[0]
            original(port, frame, cycle)

        board.egress = egress

    # Sample APB completions in mid cycle, so the value seen is the one the edge takes
    async def _core_loop(self):
        dut = self.dut
        await RisingEdge(dut.core_clk)
        self.core_zero = round(get_sim_time("ps"))
        while True:
            await FallingEdge(dut.core_clk)
            if not (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value)
                    and int(dut.s_apb_pready.value) and int(dut.s_apb_pwrite.value)):
                continue
            if int(dut.s_apb_pslverr.value):
                continue
            cycle = self.core_cycle_at(round(get_sim_time("ps")))
            self._apb_write(cycle, int(dut.s_apb_paddr.value), int(dut.s_apb_pwdata.value),
                            int(dut.s_apb_pstrb.value))

    def _apb_write(self, cycle, address, data, strobes):
        mask = sum(0xFF << (8 * byte) for byte in range(4) if (strobes >> byte) & 1)
        offset = address - regs.REG_COL_MARK(0)
        stride = regs.REG_COL_MARK_STRIDE
        if 0 <= offset < stride * self.ports and offset % stride == 0:
            column = offset // stride
            self.shadow[column] = (self.shadow[column] & ~mask) | (data & mask)
            return
        if address != regs.REG_COL_COMMIT or not (data & mask & regs.COMMIT_GO):
            return
        column = (data & mask & regs.COMMIT_INDEX_MASK) >> regs.COMMIT_INDEX_SHIFT
        if column >= self.ports:
            return
        self.timeline[column].append((cycle, self.shadow[column]))
        self.commits.append((cycle, column, self.shadow[column]))

    # Sample the ingress handshakes in mid cycle, taken at the next link edge
    async def _link_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.link_clk)
            rise = round(get_sim_time("ps"))
            await FallingEdge(dut.link_clk)
            if self.env.in_reset or self.core_zero is None:
                continue
            accepted = int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
            if not accepted:
                continue
            last = int(dut.s_axis_tlast.value)
            edge = rise + LINK_PERIOD_PS
            port = 0
            while accepted:
                if accepted & 1:
                    self._word_in(port, edge, (last >> port) & 1)
                accepted >>= 1
                port += 1

    def _word_in(self, row, edge, last):
        if not self.open[row]:
            self.current[row] = self._lane_packet(row)
        self.current[row]["times"].append(edge)
        self.open[row] = not last

    def _lane_packet(self, row):
        """Open a lane packet, named by its header or by its place among the gang's packets."""
        group = row // LANES
        ganged = self.env.is_ganged(row)
        if self.gang_seen.get(group) != ganged:
            self.gang_seen[group] = ganged
            self.gang_epoch[group] += 1
            for lane in range(LANES):
                self.gang_count[LANES * group + lane] = 0
        record = {"ident": None, "gang": None, "times": []}
        if ganged:
            record["gang"] = (group, self.gang_epoch[group], self.gang_count[row])
            self.gang_count[row] += 1
        if not ganged or row % LANES == 0:
            word = int(getattr(self.dut, f"s_axis_p{row}_tdata").value)
            record["ident"] = ident_of(word)
        self.lane_packets[row].append(record)
        return record

    # Word accept times per packet: one list per lane, lane 0 alone for a port
    def _accept_times(self):
        lane_zero = {}
        for row in range(0, self.ports, LANES):
            for record in self.lane_packets[row]:
                if record["gang"] is not None:
                    lane_zero[record["gang"]] = record["ident"]
        times = defaultdict(dict)
        for row in range(self.ports):
            for record in self.lane_packets[row]:
                if record["gang"] is None:
                    times[record["ident"]][0] = record["times"]
                    continue
                ident = lane_zero.get(record["gang"])
                if ident is not None:
                    times[ident][row % LANES] = record["times"]
        return times

    def _pops(self, packet, lanes, output_gang):
        """Pop cycles of the packet's words in the crosspoint that decides at an output.

        A port row pops each word alone, and an input gang pops each beat once
        its latest lane holds its word. The deciding crosspoint of a gang holds
        one slice, lane 0's words.
        """
        words = packet.declared_words
        if packet.src_gang:
            pops = []
            for beat in range(beats_of(words)):
                edges = [lanes.get(lane, [])[beat] if beat < len(lanes.get(lane, [])) else None
                         for lane in range(LANES)]
                pops.append(None if None in edges
                            else self.core_edge_after(max(edges)) + GANG_POP_DELAY)
            return pops
        edges = lanes.get(0, [])
        pops = [self.core_edge_after(edges[index]) + POP_DELAY if index < len(edges) else None
                for index in range(words)]
        return pops[::LANES] if output_gang else pops

    def _residence(self, packet, port, header):
        """Lowest and highest residence of a copy, the highest None when unbounded."""
        if packet.residence is True:
            value = residence_of(header)
            return (value, None) if value == RES_SATURATED else (value, value)
        timing = packet.residence_timing.get(port)
        if timing is None:
            return 0, None
        low, high = residence_range(timing)
        return low, None if high == RES_SATURATED else high

    def _region(self, row, cls):
        sizes = self.env.adapters[row].region_sizes
        return sizes[cls] if cls < len(sizes) else 0

    # Place every copy's compare and classify its decision
    def judge(self):
        env = self.env
        board = env.scoreboard
        times = self._accept_times()
        flows = defaultdict(list)
        pops = {}
        for packet in board.packets.values():
            lanes = times.get(packet.ident)
            if not lanes:
                continue
            for out in packet.outputs(self.ports):
                if out not in packet.delivered and board.outcome_at(packet, out) not in DELIVERED:
                    continue
                pops[(packet.ident, out)] = self._pops(packet, lanes, out in packet.gang_outputs)
                flows[(packet.src, out, packet.cls)].append(packet)

        # Order each flow as its input popped it, then judge every delivered copy
        for key, flow in flows.items():
            flow.sort(key=lambda packet, out=key[1]: _first(pops[(packet.ident, out)]))
            for index, packet in enumerate(flow):
                if key[1] in packet.delivered:
                    self._judge_copy(packet, key[1], flow[index:], pops)
        return self.copies

    def _options(self, packet, out, arrival, residence, flow, margin):
        """Words held, compare cycles, settings and decisions that a margin allows."""
        low, high = residence
        if arrival is None:
            held = (0, math.inf)
            earliest, latest = 0, None
        else:
            held = held_range(arrival, low, high, flow, margin)
            earliest = arrival - margin + low + 1
            latest = None if high is None else arrival + margin + high + 1
        region = self._region(packet.src, packet.cls)
        settings = settings_between(self.timeline[out], earliest, latest)
        options = set()
        for value in settings:
            thresholds, enabled = decode_col_mark(value)
            for words in held:
                if words == math.inf:
                    options.add(enabled and thresholds[packet.cls] <= SIXTEENTHS)
                else:
                    options.add(mark_decision(words, region, thresholds[packet.cls], enabled))
        return held, (earliest, latest), region, settings, frozenset(options)

    def _judge_copy(self, packet, out, later, pops):
        header = self.headers.get((packet.ident, out))
        if header is None:
            self.env.error(f"marking: no header recorded for packet {packet.ident} at output "
                           f"{out}")
            return None
        own = pops[(packet.ident, out)]
        arrival = own[0] if own else None
        residence = self._residence(packet, out, header)
        flow = [pops[(other.ident, out)] for other in later]
        margin = GANG_MARGIN if packet.src_gang else MARGIN
        held, compare, region, settings, options = self._options(packet, out, arrival, residence,
                                                                 flow, margin)
        sent = mark_of(packet.words[0])
        seen = None if sent else bool(mark_of(header))
        copy = Copy(packet.ident, packet.src, out, packet.cls, held, compare, region, options,
                    seen, sent)
        self.copies.append(copy)
        if seen is not None and seen not in options:
            self.env.error(f"marking: packet {packet.ident} from input {packet.src} class "
                           f"{packet.cls} at output {out}: mark {int(seen)}, expected "
                           f"{int(not seen)} with {held[0]} to {held[1]} words held of {region}, "
                           f"compare in core cycles {compare[0]} to {compare[1]}, COL_MARK "
                           f"{[hex(value) for value in sorted(settings)]}")

        # Count the copies that the window without margin would refuse, for information
        exact = self._options(packet, out, arrival, residence, flow, 0)[4]
        if seen is not None and seen not in exact:
            self.outside_exact += 1
        return copy

    def summary(self, name, limit=UNCERTAIN_LIMIT):
        """Count the copies by class of decision, and fail if the check is empty."""
        counts = Counter()
        for copy in self.copies:
            if copy.seen is None:
                counts["hidden"] += 1
            elif len(copy.options) > 1:
                counts["uncertain"] += 1
            elif True in copy.options:
                counts["marked"] += 1
            else:
                counts["unmarked"] += 1
        visible = counts["marked"] + counts["unmarked"] + counts["uncertain"]
        share = counts["uncertain"] / visible if visible else 1.0
        self.env.log.info("%s: %d copies certainly marked, %d certainly not, %d uncertain "
                          "(%.1f%%), %d sent with the mark bit set", name, counts["marked"],
                          counts["unmarked"], counts["uncertain"], 100 * share, counts["hidden"])
        held = sorted(copy.held[0] for copy in self.copies if copy.held[0] == copy.held[1])
        if held:
            self.env.log.info("%s: words held at the compare of the copies known exactly, from "
                              "%d to %d, median %d", name, held[0], held[-1], held[len(held) // 2])
        self.env.log.info("%s: %d copies fall outside the window taken with no margin, which "
                          "only the margin allows", name, self.outside_exact)
        if share > limit:
            self.env.error(f"{name}: {100 * share:.1f}% of the copies are uncertain, above "
                           f"{100 * limit:.0f}%, so the check is empty")
        self.counts = counts
        return counts

    def congested_bounds(self, out):
        """Lowest and highest OUT_CONGESTED of an output from the judged copies."""
        low = high = 0
        for copy in self.copies:
            if copy.out != out:
                continue
            if copy.seen is not None:
                low += int(copy.seen)
                high += int(copy.seen)
            elif copy.options == {True}:
                low += 1
                high += 1
            elif True in copy.options:
                high += 1
        return low, high

    async def check_congested(self, outputs=None):
        """Read OUT_CONGESTED of every output and compare it with the delivered marks."""
        env = self.env
        outputs = range(self.ports) if outputs is None else outputs
        for out in outputs:
            seen = await env.read_reg(stat_address(out, regs.REG_STAT_OUT_CONGESTED_OFFSET))
            low, high = self.congested_bounds(out)
            if env.is_member(out):
                low = high = 0
            if not low <= seen <= high:
                env.error(f"marking: OUT_CONGESTED of output {out} reads {seen}, expected "
                          + (f"{low}" if low == high else f"{low} to {high}"))
            env.log.info("marking: OUT_CONGESTED of output %d reads %d, expected %s", out, seen,
                         f"{low}" if low == high else f"{low} to {high}")

    def shares(self):
        """Marked share of the visible copies of each input."""
        marked = Counter()
        total = Counter()
        for copy in self.copies:
            if copy.seen is None:
                continue
            total[copy.src] += 1
            marked[copy.src] += int(copy.seen)
        return {src: (marked[src], total[src]) for src in sorted(total)}


def held_range(arrival, low, high, flow, margin):
    """Lowest and highest words held at a compare, from the pop cycles of the flow.

    flow lists the pop cycles of the packet's own words in the deciding
    crosspoint, then those of every later packet of its input, output and
    class. The compare is in core cycle arrival + residence + 1, the residence
    between low and high (None for no upper bound), and a word counts when it
    popped 7 core cycles before the compare or earlier. Every pop but the
    packet's own first, which is the arrival itself, gets the margin.
    """
    held_low = held_high = 0
    latest = high - (COUNT_DELAY - 1) if high is not None else None
    for number, pops in enumerate(flow):
        for index, pop in enumerate(pops):
            if pop is None:
                held_high += 1
                continue
            offset = pop - arrival
            slack = 0 if number == 0 and index == 0 else margin
            if offset + slack <= low - (COUNT_DELAY - 1):
                held_low += 1
                held_high += 1
            elif latest is not None and offset - slack > latest:
                return held_low, held_high
            else:
                held_high += 1
    return held_low, held_high if latest is not None else math.inf


def settings_between(timeline, earliest, latest):
    """COL_MARK values that a compare between two core cycles may have used.

    timeline lists (completion cycle, value) of the column's commits, the
    first entry the value before any commit. A compare in the cycle of
    completion or earlier takes the old value, one from the fifth cycle after
    it the new one, and one in between either.
    """
    current = timeline[0][1]
    allowed = set()
    for cycle, value in timeline[1:]:
        if earliest >= cycle + COMMIT_DELAY:
            current = value
            continue
        if latest is not None and latest <= cycle:
            break
        allowed.add(current)
        current = value
    allowed.add(current)
    return allowed


def _first(pops):
    return pops[0] if pops and pops[0] is not None else math.inf


def self_check():
    """Check the rule and the register fields on worked cases."""
    assert mark_decision(16, 32, 8, True) and not mark_decision(15, 32, 8, True)
    assert decode_col_mark(encode_col_mark([0, 8, 16, 31], True)) == ((0, 8, 16, 31), True)
    assert encode_col_mark([0, 8, 16, 31], True) == 0x9F10_0800

    # Check the write window: a residence of 10 compares in A + 11, so pops up
    # to A + 4 count, with one core cycle of margin either side
    packet = [100, 101, 102]
    later = [103, 104, 105, 106, 107]
    assert held_range(100, 10, 10, [packet, later], 1) == (4, 6)
    assert held_range(100, 10, 10, [packet, later], 0) == (5, 5)
    assert held_range(100, 5, 5, [packet], 0) == (0, 0)
    assert held_range(100, 6, 6, [packet], 0) == (1, 1)
    assert held_range(100, 6, None, [packet, later], 1) == (1, math.inf)

    # Check the commit window around a completion in core cycle 100
    timeline = [(None, 0), (100, 1), (200, 2)]
    assert settings_between(timeline, 95, 100) == {0}
    assert settings_between(timeline, 101, 101) == {0, 1}
    assert settings_between(timeline, 104, 104) == {0, 1}
    assert settings_between(timeline, 105, 105) == {1}
    assert settings_between(timeline, 150, None) == {1, 2}
    assert settings_between(timeline, 205, 300) == {2}
