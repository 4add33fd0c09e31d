# Output scheduler unit tests

import os
from collections import deque

import cocotb

from osched_model import (
    CLASSES,
    LANES,
    STUCK_CYCLES,
    OschedChecker,
    OsPacket,
    RowStub,
    gang_beats,
    pad_lanes,
)
from unit_bench import Bench, get
from unit_defs import D, pack

MAX_WORDS = D["MAX_WORDS"]
DEFAULT_QUANTUM = 40

# Link cycles per core cycles (390.625 MHz against 450 MHz)
LINK_CYCLES = 125
CORE_CYCLES = 144

# Timeout discard limit L of the interface specification, in core cycles,
# for one pending discard and for each other discard of the column
TIMEOUT_LIMIT = 192
TIMEOUT_LIMIT_EACH = 16


class Egress:
    """Egress FIFO stand-in that frees entries at a given rate."""

    def __init__(self, rng, delay=8, p_drain=1.0, burst=2):
        self.rng = rng
        self.delay = delay
        self.p_drain = p_drain
        self.burst = burst
        self.entries = deque()

    def add(self, cycle):
        self.entries.append(cycle + self.delay)

    def step(self, cycle):
        count = 0
        while (
            count < self.burst
            and self.entries
            and self.entries[0] <= cycle
            and self.rng.random() < self.p_drain
        ):
            self.entries.popleft()
            count += 1
        return count


class LinkEgress(Egress):
    """Egress FIFO stand-in that frees one entry per link cycle, 125 in every 144 core cycles."""

    def __init__(self, rng, delay=8):
        super().__init__(rng, delay=delay, burst=1)
        self.phase = 0

    def step(self, cycle):
        self.phase += LINK_CYCLES
        if self.phase < CORE_CYCLES:
            return 0
        self.phase -= CORE_CYCLES
        if self.entries and self.entries[0] <= cycle:
            self.entries.popleft()
            return 1
        return 0


def random_length(rng, words):
    if words == 1:
        return D["MIN_BYTES"] // 4
    return rng.randrange(32 * (words - 1) + 4, 32 * words + 1, 4) // 4


class OschedBench(Bench):
    def __init__(
        self,
        dut,
        seed,
        max_cycles,
        ct_enable=0,
        threshold=1,
        quanta=None,
        p_gap=0.0,
        row_gang=(),
        col_gang=False,
        col_lane=0,
    ):
        super().__init__(dut, seed, max_cycles)
        self.rows = len(dut.m_cmd_sel)
        self.ct_enable = ct_enable
        self.threshold = threshold
        self.quanta = quanta or [DEFAULT_QUANTUM] * CLASSES
        self.row_gang = set(row_gang)
        self.col_gang = col_gang
        self.col_lane = col_lane
        self.stubs = [
            RowStub(row, self.rng, ct_enable, threshold, p_gap, self.step_words(row))
            for row in range(self.rows)
        ]
        self.checker = self.new_checker()
        self.egress = Egress(self.rng)
        # Egress FIFOs of lanes 1 to 3 when the column leads an output gang
        self.lane_egress = [Egress(self.rng) for _ in range(1, LANES)]
        self.spurious_returns = False
        self.feed = None
        self.in_reset = False
        self.read_cycles = []
        window = os.environ.get("UNIT_TRACE", "")
        self.trace_window = tuple(int(x) for x in window.split(":")) if window else (0, -1)

    def new_checker(self):
        return OschedChecker(self, self.rows, self.row_gang, self.col_gang, self.col_lane)

    def step_words(self, row):
        return LANES if row in self.row_gang and not self.col_gang else 1

    def gang_leader(self):
        return self.col_gang and self.col_lane == 0

    def sources(self):
        """Rows that push packets: every row but the members of input gangs."""
        return [row for row in range(self.rows) if row not in self.row_gang or row % LANES == 0]

    def offer_words(self, stub, cls, words, mark, p_short=0.0):
        """Offer a packet of the given words as this column's crosspoint counts it."""
        rng = self.rng
        units = random_length(rng, words)
        declared = gang_beats(words) if self.gang_leader() else words
        count = declared
        if declared > 1 and rng.random() < p_short:
            count = rng.randint(1, declared - 1)
        stub.offer(cls, declared, units, mark, count)

    def trace(self, text):
        if self.trace_window[0] <= self.cycle <= self.trace_window[1]:
            self.log.info("trace %d: %s", self.cycle, text)

    def configure(self):
        dut = self.dut
        dut.cfg_ct_enable.value = self.ct_enable
        dut.cfg_ct_threshold.value = self.threshold
        dut.cfg_quanta.value = pack(self.quanta, D["QUANTUM_W"])
        dut.cfg_out_enable.value = 1
        dut.ctl_row_discard.value = 0
        dut.s_tmo_valid.value = 0
        dut.s_tmo_tag.value = 0
        dut.cfg_row_gang.value = sum(1 << row for row in self.row_gang)
        dut.cfg_col_gang.value = int(self.col_gang)
        dut.cfg_col_lane.value = self.col_lane
        dut.s_gang_credit_return.value = 0

    def drive_idle(self):
        dut = self.dut
        rows = self.rows
        rng = self.rng
        dut.s_push_valid.value = 0
        for name, width in (
            ("s_push_class", D["CLASS_W"]),
            ("s_push_tag", D["TAG_W"]),
            ("s_push_words", D["WORDS_W"]),
            ("s_push_units", D["UNITS_W"]),
            ("s_push_mark", 1),
            ("s_push_errored", 1),
            ("s_push_complete", 1),
        ):
            getattr(dut, name).value = rng.getrandbits(rows * width)
        dut.s_prog_open_valid.value = 0
        dut.s_prog_open_tag.value = 0
        dut.s_prog_open_words.value = 0
        dut.s_prog_done_tag.value = 0
        dut.s_prog_done_words.value = 0
        dut.s_eg_credit_return.value = 0
        dut.s_gang_credit_return.value = 0

    def drive(self, pushes):
        dut = self.dut
        rng = self.rng
        valid = 0
        fields = {
            "class": [],
            "tag": [],
            "words": [],
            "units": [],
            "mark": [],
            "errored": [],
            "complete": [],
        }
        for row, packet in enumerate(pushes):
            if packet is None:
                fields["class"].append(rng.getrandbits(D["CLASS_W"]))
                fields["tag"].append(rng.getrandbits(D["TAG_W"]))
                fields["words"].append(rng.getrandbits(D["WORDS_W"]))
                fields["units"].append(rng.getrandbits(D["UNITS_W"]))
                fields["mark"].append(rng.getrandbits(1))
                fields["errored"].append(rng.getrandbits(1))
                fields["complete"].append(rng.getrandbits(1))
                continue
            valid |= 1 << row
            words = packet.count if packet.push_complete else packet.declared
            fields["class"].append(packet.cls)
            fields["tag"].append(packet.tag)
            fields["words"].append(words)
            fields["units"].append(packet.units)
            fields["mark"].append(packet.mark)
            fields["errored"].append(packet.errored)
            fields["complete"].append(packet.push_complete)
            self.trace(f"push {packet} complete={packet.push_complete}")
        dut.s_push_valid.value = valid
        dut.s_push_class.value = pack(fields["class"], D["CLASS_W"])
        dut.s_push_tag.value = pack(fields["tag"], D["TAG_W"])
        dut.s_push_words.value = pack(fields["words"], D["WORDS_W"])
        dut.s_push_units.value = pack(fields["units"], D["UNITS_W"])
        dut.s_push_mark.value = pack(fields["mark"], 1)
        dut.s_push_errored.value = pack(fields["errored"], 1)
        dut.s_push_complete.value = pack(fields["complete"], 1)
        self.drive_control()
        exports = [stub.export for stub in self.stubs]
        dut.s_prog_open_valid.value = pack([item[0] for item in exports], 1)
        dut.s_prog_open_tag.value = pack([item[1] for item in exports], D["TAG_W"])
        dut.s_prog_open_words.value = pack([item[2] for item in exports], D["WORDS_W"])
        dut.s_prog_done_tag.value = pack([item[3] for item in exports], D["TAG_W"])
        dut.s_prog_done_words.value = pack([item[4] for item in exports], D["WORDS_W"])

    def drive_control(self):
        dut = self.dut
        checker = self.checker
        dut.cfg_out_enable.value = int(checker.disabled_since is None)
        dut.ctl_row_discard.value = sum(1 << row for row in checker.row_discard)
        valid = 0
        tags = [0] * (self.rows * CLASSES)
        for (row, cls), tag in checker.timeouts.items():
            valid |= 1 << (row * CLASSES + cls)
            tags[row * CLASSES + cls] = tag
        dut.s_tmo_valid.value = valid
        dut.s_tmo_tag.value = pack(tags, D["TAG_W"])

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        sel = get(dut.m_cmd_sel)
        op = get(dut.m_cmd_op)
        cls = get(dut.m_cmd_class)
        first = get(dut.m_cmd_first)
        last = get(dut.m_cmd_last)
        words = get(dut.m_cmd_words)
        meta = (
            get(dut.m_meta_valid),
            get(dut.m_meta_first),
            get(dut.m_meta_last),
            get(dut.m_meta_row),
            get(dut.m_meta_class),
            get(dut.m_meta_drop),
            get(dut.m_meta_filler),
        )
        discard = get(dut.m_evt_discard)
        reason = get(dut.m_evt_discard_reason)
        gang = (get(dut.m_cmd_free_sel), get(dut.m_cmd_lane_pad), get(dut.m_cmd_row_gang))
        if sel:
            self.trace(
                f"command sel={sel:#x} op={op} class={cls} first={first} last={last} words={words} "
                f"free={gang[0]:#x} pad={gang[1]:#x} row_gang={gang[2]}"
            )
        if self.in_reset:
            if sel or meta[0] or discard:
                self.error("command issued during reset")
            return
        reads_before = self.checker.reads
        ended = self.checker.command(
            cycle, sel, op, cls, first, last, words, meta, discard, reason, gang
        )
        if self.checker.reads > reads_before:
            self.egress.add(cycle)
            if self.gang_leader():
                for egress in self.lane_egress:
                    egress.add(cycle)
            self.read_cycles.append(cycle)
        if ended is not None:
            self.stubs[ended.row].credit_back(cycle, ended.cls)

    async def run(self, cycles, feeding=True):
        for _ in range(cycles):
            self.sample()
            returned = self.egress.step(self.cycle)
            lanes = [egress.step(self.cycle) for egress in self.lane_egress]
            self.checker.credits_returned(returned, lanes)
            if feeding and self.feed is not None:
                self.feed(self)
            pushes = [stub.step(self.cycle) for stub in self.stubs]
            for packet in pushes:
                if packet is not None:
                    self.checker.pushed(packet)
            self.drive(pushes)
            self.dut.s_eg_credit_return.value = returned
            self.dut.s_gang_credit_return.value = sum(
                count << (2 * lane) for lane, count in enumerate(lanes)
            )
            if self.spurious_returns:
                # A member column's reader returns its credits to the leader,
                # and its own scheduler must not count them
                self.dut.s_eg_credit_return.value = self.rng.randrange(3)
            await self.step()

    async def reset(self, cycles=4):
        self.in_reset = True
        self.dut.rst.value = 1
        for _ in range(cycles):
            self.drive_idle()
            await self.step()
            self.sample()
        self.dut.rst.value = 0
        self.in_reset = False

    def stubs_idle(self):
        return all(
            stub.writing is None and not stub.incoming and not any(stub.unpushed)
            for stub in self.stubs
        )

    async def drain(self, limit=12000):
        self.log.info("draining at cycle %d", self.cycle)
        self.egress.p_drain = 1.0
        for egress in self.lane_egress:
            egress.p_drain = 1.0
        for _ in range(limit):
            await self.run(1, feeding=False)
            if self.stubs_idle() and self.checker.pending() == 0:
                break
        await self.run(10, feeding=False)
        if self.checker.pending():
            heads = [
                f"{queue[0]} pushed at {queue[0].push_cycle} read {queue[0].read_next}"
                for queue in self.checker.queues.values()
                if queue
            ]
            self.error(f"{self.checker.pending()} pushed packets never served, heads {heads[:6]}")
        if not self.stubs_idle():
            self.error("crosspoint stand-ins still hold packets")
        self.log.info(
            "served %d packets, %d discards, %d reads",
            self.checker.packets_done,
            self.checker.discards,
            self.checker.reads,
        )

    def rate(self, start, cycles):
        reads = sum(1 for cycle in self.read_cycles if start < cycle <= start + cycles)
        return reads / cycles


def random_feed(classes, load=0.9, p_mark=0.1, p_short=0.0, min_words=1, max_words=MAX_WORDS,
                limit=6, rows=None, per_packet=False):
    """Offer packets at a load in words (or packets) per cycle over the column."""

    def feed(bench):
        rng = bench.rng
        sources = len(rows) if rows is not None else bench.rows
        mean = 1 if per_packet else (min_words + max_words) / 2
        p_load = load / (sources * mean)
        for stub in bench.stubs:
            if rows is not None and stub.row not in rows:
                continue
            if rng.random() >= p_load:
                continue
            cls = rng.choice(classes)
            if stub.backlog(cls) >= limit:
                continue
            declared = rng.randint(min_words, max_words)
            count = declared
            if declared > 1 and rng.random() < p_short:
                count = rng.randint(1, declared - 1)
            mark = int(rng.random() < p_mark)
            stub.offer(cls, declared, random_length(rng, declared), mark, count)

    return feed


def saturate_feed(classes, words, rows=None, depth=3, units=None):
    def feed(bench):
        rng = bench.rng
        for stub in bench.stubs:
            if rows is not None and stub.row not in rows:
                continue
            for cls in classes:
                while stub.backlog(cls) < depth:
                    count = words if isinstance(words, int) else rng.randint(*words)
                    stub.offer(cls, count, units or random_length(rng, count), 0)

    return feed


async def start_bench(dut, seed, max_cycles, **options):
    bench = OschedBench(dut, seed, max_cycles, **options)
    bench.configure()
    await bench.start()
    await bench.reset()
    return bench


@cocotb.test()
async def os_random_one_class(dut):
    bench = await start_bench(dut, 11, 30000)
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.8)
    bench.feed = random_feed([0], load=0.95)
    bench.log.info("random one-class traffic at link-rate egress")
    await bench.run(5000)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_random_four_class(dut):
    bench = await start_bench(dut, 12, 30000, quanta=[40, 20, 60, 100])
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.85)
    bench.feed = random_feed([0, 1, 2, 3], load=0.95)
    bench.log.info("random four-class traffic at link-rate egress")
    await bench.run(5000)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_round_robin(dut):
    bench = await start_bench(dut, 13, 20000)
    bench.feed = saturate_feed([0], 2)
    bench.log.info("every row backlogged with two-word packets")
    await bench.run(300)
    bench.checker.starts = [0] * bench.rows
    bench.checker.fairness = True
    bench.checker.rotation = list(range(bench.rows))
    await bench.run(3000)
    bench.log.info("starts per row %s", bench.checker.starts)
    bench.checker.fairness = False
    bench.checker.rotation = None
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_round_robin_sparse(dut):
    bench = await start_bench(dut, 22, 20000)
    rows = sorted(bench.rng.sample(range(bench.rows), 5))
    bench.feed = saturate_feed([0], (1, 4), rows=rows)
    bench.log.info("rows %s backlogged with one- to four-word packets", rows)
    await bench.run(200)
    bench.checker.rotation = rows
    await bench.run(2000)
    bench.checker.rotation = None
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_class0_priority(dut):
    bench = await start_bench(dut, 14, 30000)
    low = saturate_feed([1, 2, 3], (6, 10), depth=2)
    high = random_feed([0], load=0.1, p_mark=0.0, max_words=4, limit=2)

    def feed(bench):
        low(bench)
        high(bench)

    bench.feed = feed
    bench.log.info("classes 1 to 3 backlogged, class 0 arriving sparsely")
    await bench.run(5000)
    await bench.drain()
    bench.finish()


async def check_shares(bench, quanta, window, tolerance):
    """Compare the units served to classes 1 to 3 with their quanta after a warm-up."""
    await bench.run(500)
    before = list(bench.checker.units_served)
    await bench.run(window)
    served = [after - start for after, start in zip(bench.checker.units_served, before)]
    total = sum(served[1:])
    share = [served[cls] / total for cls in (1, 2, 3)]
    weight = [quanta[cls] / sum(quanta[1:]) for cls in (1, 2, 3)]
    bench.log.info("unit shares %s, quanta shares %s", share, weight)
    for cls, got, want in zip((1, 2, 3), share, weight):
        if abs(got - want) > tolerance * want:
            bench.error(f"class {cls} got {got:.3f} of the units, quanta give {want:.3f}")


@cocotb.test()
async def os_drr_weights(dut):
    quanta = [40, 40, 80, 120]
    bench = await start_bench(dut, 15, 30000, quanta=quanta)
    bench.feed = saturate_feed([1, 2, 3], (1, MAX_WORDS), depth=2)
    bench.log.info("classes 1 to 3 backlogged with quanta %s", quanta[1:])
    await check_shares(bench, quanta, 5000, 0.1)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_drr_rotation(dut):
    quanta = [80, 80, 80, 80]
    bench = await start_bench(dut, 23, 20000, quanta=quanta)
    bench.feed = saturate_feed([1, 2, 3], MAX_WORDS, depth=2, units=D["MAX_BYTES"] // 4)
    bench.log.info("classes 1 to 3 backlogged with maximum packets, one quantum each")
    await bench.run(300)
    bench.checker.class_rotation = [1, 2, 3]
    await bench.run(3000)
    bench.checker.class_rotation = None
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_drr_small_quanta(dut):
    bench = await start_bench(dut, 24, 60000)
    bench.feed = saturate_feed([1, 2, 3], (1, MAX_WORDS), depth=2)
    for quanta in ([1, 20, 40, 80], [1, 1, 2, 3]):
        bench.quanta = quanta
        bench.configure()
        bench.log.info("classes 1 to 3 backlogged with quanta %s, below the packet sizes", quanta[1:])
        await check_shares(bench, quanta, 8000, 0.03)
    await bench.drain()
    bench.finish()


async def check_back_to_back(dut, seed, feed, source):
    """Run one-word packets from the given source and check the read rate."""
    bench = await start_bench(dut, seed, 20000)
    bench.feed = feed
    bench.log.info("one-word packets from %s", source)
    await bench.run(300)
    start = bench.cycle
    await bench.run(1000)
    rate = bench.rate(start, 1000)
    bench.log.info("read rate %.3f per cycle", rate)
    if rate < 0.95:
        bench.error(f"read rate {rate:.3f} per cycle from {source}, expected at least 0.95")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_back_to_back_rows(dut):
    await check_back_to_back(dut, 16, saturate_feed([0], 1, depth=4), "every row")


@cocotb.test()
async def os_back_to_back_one_row(dut):
    await check_back_to_back(dut, 17, saturate_feed([0], 1, rows=[5], depth=12), "row 5, class 0")


@cocotb.test()
async def os_egress_credit(dut):
    bench = await start_bench(dut, 18, 20000)
    bench.egress = Egress(bench.rng, delay=6, p_drain=0.0)
    bench.feed = random_feed([0], load=1.0, p_mark=0.0)
    bench.log.info("egress held off")
    await bench.run(400)
    if bench.checker.reads != D["EG_FIFO_DEPTH"]:
        bench.error(f"{bench.checker.reads} reads with egress held, expected {D['EG_FIFO_DEPTH']}")
    bench.log.info("egress at link rate")
    bench.egress.p_drain = 0.87
    bench.egress.burst = 1
    await bench.run(1500)
    bench.egress.p_drain = 0.0
    bench.log.info("egress held again")
    await bench.run(300)
    outstanding = bench.checker.reads - bench.checker.returned_before
    if outstanding != D["EG_FIFO_DEPTH"]:
        bench.error(f"{outstanding} reads outstanding with egress held, expected {D['EG_FIFO_DEPTH']}")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_discard_without_credit(dut):
    bench = await start_bench(dut, 19, 20000)
    bench.egress = Egress(bench.rng, delay=6, p_drain=0.0)
    bench.feed = random_feed([0, 1, 2, 3], load=0.9, p_mark=1.0, per_packet=True)
    bench.log.info("marked packets only, egress held off")
    await bench.run(1500)
    bench.feed = None
    await bench.run(200)
    if bench.checker.pending():
        heads = [
            f"{queue[0]} pushed at {queue[0].push_cycle}"
            for queue in bench.checker.queues.values()
            if queue
        ]
        bench.error(f"{bench.checker.pending()} marked packets not discarded, heads {heads[:6]}")
    if bench.checker.reads:
        bench.error(f"{bench.checker.reads} reads of marked packets")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_cut_through(dut):
    bench = await start_bench(dut, 20, 30000, ct_enable=1, threshold=3, p_gap=0.4)
    bench.feed = random_feed([0, 1, 2, 3], load=0.9, p_mark=0.1, p_short=0.15, min_words=2)
    bench.log.info("cut-through at threshold 3 with slow writes")
    await bench.run(5000)
    await bench.drain()
    bench.log.info("%d cut-through pushes", bench.checker.incomplete)
    if bench.checker.incomplete < 50:
        bench.error(f"only {bench.checker.incomplete} cut-through pushes")
    bench.finish()


@cocotb.test()
async def os_reset_mid_traffic(dut):
    bench = await start_bench(dut, 21, 30000)
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.8)
    bench.feed = random_feed([0, 1, 2, 3], load=1.0)
    bench.log.info("random traffic, then reset in mid-traffic")
    await bench.run(1500)
    await bench.reset(3)
    for stub in bench.stubs:
        stub.reset()
    bench.checker = bench.new_checker()
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.8)
    bench.log.info("pushing in the first cycle after reset")
    stub = bench.stubs[3]
    packet = OsPacket(3, 0, 0, 1, random_length(bench.rng, 1), 0, 1)
    packet.written = 1
    packet.final = 1
    packet.complete_cycle = bench.cycle - 10
    stub.unpushed[0].append(packet)
    stub.next_tag = 1
    stub.last_done = packet
    stub.export_next = (0, 0, 0, packet.tag, 1)
    await bench.run(1)
    if packet.push_cycle is None:
        bench.error("no push in the first cycle after reset")
    await bench.run(2000)
    await bench.drain()
    bench.finish()


def reason_count(bench, reason):
    return bench.checker.reasons.get(reason, 0)


@cocotb.test()
async def os_row_discard(dut):
    bench = await start_bench(dut, 24, 30000, ct_enable=1, threshold=2, p_gap=0.3)
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.8)
    bench.feed = random_feed([0, 1, 2, 3], load=0.9, p_mark=0.05)
    rows = {1, 2}
    bench.log.info("random traffic, then rows %s discard their packets", sorted(rows))
    await bench.run(1000)
    bench.checker.row_discard = rows
    bench.checker.row_discard_cycle = bench.cycle
    starts = list(bench.checker.starts)
    await bench.run(2000)
    drained = reason_count(bench, D["DISC_DRAIN"])
    served = [after - before for after, before in zip(bench.checker.starts, starts)]
    bench.log.info("%d drain discards, starts per row %s", drained, served)
    if drained < 15:
        bench.error(f"only {drained} packets discarded for the row drain")
    others = sum(count for row, count in enumerate(served) if row not in rows)
    if others < 6 * (bench.rows - len(rows)):
        bench.error(f"other rows started only {others} packets beside the drain")
    bench.log.info("rows back to normal")
    bench.checker.row_discard = set()
    await bench.run(500)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_output_drain(dut):
    bench = await start_bench(dut, 25, 30000, ct_enable=1, threshold=3, p_gap=0.2)
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.8)
    bench.feed = random_feed([0, 1, 2, 3], load=0.9, p_mark=0.05)
    bench.log.info("random traffic, then the output is disabled")
    await bench.run(1500)
    bench.checker.disabled_since = bench.cycle
    reads = bench.checker.reads
    await bench.run(2000)
    disabled = reason_count(bench, D["DISC_DISABLED"])
    bench.log.info("%d packets discarded while disabled", disabled)
    if disabled < 100:
        bench.error(f"only {disabled} packets discarded on the disabled output")
    if bench.checker.reads - reads > 2 * MAX_WORDS:
        bench.error(f"{bench.checker.reads - reads} words read after the output was disabled")
    bench.log.info("output enabled again")
    bench.checker.disabled_since = None
    await bench.run(1000)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_stuck_egress(dut):
    bench = await start_bench(dut, 26, 30000)
    bench.egress = Egress(bench.rng, delay=6, p_drain=0.0)
    bench.feed = saturate_feed([0], MAX_WORDS, rows=[2], depth=3)
    bench.log.info("egress held with a packet in progress")
    await bench.run(200)
    bench.feed = None
    owed = 2 * MAX_WORDS - D["EG_FIFO_DEPTH"]
    if bench.checker.reads != D["EG_FIFO_DEPTH"]:
        bench.error(f"{bench.checker.reads} reads before the disable, expected {D['EG_FIFO_DEPTH']}")
    bench.log.info("output disabled, egress still held")
    since = bench.cycle
    bench.checker.disabled_since = since
    await bench.run(STUCK_CYCLES + 100)
    first = bench.checker.first_drop
    bench.log.info("first dropped word at cycle %s, %d dropped", first, bench.checker.dropped)
    if first is None or not since + STUCK_CYCLES <= first <= since + STUCK_CYCLES + 8:
        bench.error(f"stuck rule began at cycle {first}, disabled at {since}")
    if bench.checker.dropped != owed:
        bench.error(f"{bench.checker.dropped} words dropped, expected {owed}")
    if bench.checker.pending():
        bench.error(f"{bench.checker.pending()} packets left on the disabled output")
    if bench.checker.fillers:
        bench.error("filler issued without egress credit")
    bench.log.info("egress released")
    bench.egress.p_drain = 1.0
    await bench.run(100)
    if bench.checker.fillers != 1:
        bench.error(f"{bench.checker.fillers} fillers after egress returned, expected 1")
    bench.checker.disabled_since = None
    bench.feed = saturate_feed([0], (1, MAX_WORDS), rows=[0, 3], depth=2)
    await bench.run(500)
    bench.feed = None
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_timeout_and_side_discards(dut):
    bench = await start_bench(dut, 27, 30000)
    bench.egress = Egress(bench.rng, delay=6, p_drain=0.0)
    bench.feed = saturate_feed([0], MAX_WORDS, rows=[1], depth=2)
    bench.log.info("egress held, class 0 of row 1 waits for credit")
    await bench.run(100)
    bench.feed = None
    bench.stubs[0].offer(2, 3, random_length(bench.rng, 3), 0)
    await bench.run(100)
    bench.log.info("class 2 of row 0 waits in the next register, row 3 behind it")
    bench.stubs[3].offer(2, 2, random_length(bench.rng, 2), 0)
    await bench.run(100)
    queue = bench.checker.queues[(3, 2)]
    if len(queue) != 1:
        bench.error(f"{len(queue)} packets of row 3 class 2 pushed, expected 1")
        bench.finish()
    head = queue[0]
    bench.log.info("timeout request with a stale tag")
    bench.checker.timeouts = {(3, 2): (head.tag + 1) % (1 << D["TAG_W"])}
    await bench.run(50)
    if reason_count(bench, D["DISC_TIMEOUT"]):
        bench.error("discard on a timeout request with a stale tag")
    bench.log.info("timeout request for the head of row 3 class 2")
    bench.checker.timeouts = {(3, 2): head.tag}
    await bench.run(50)
    if reason_count(bench, D["DISC_TIMEOUT"]) != 1:
        bench.error(f"{reason_count(bench, D['DISC_TIMEOUT'])} timeout discards, expected 1")
    bench.checker.timeouts = {}
    bench.log.info("marked and errored packets of other rows while credit is out")
    bench.stubs[5].offer(1, 4, random_length(bench.rng, 4), 1)
    bench.stubs[6].offer(3, 2, random_length(bench.rng, 2), 1, errored=1)
    bench.stubs[7 % bench.rows].offer(1, 1, random_length(bench.rng, 1), 1)
    await bench.run(100)
    marked = reason_count(bench, D["DISC_MARKED"])
    errored = reason_count(bench, D["DISC_ERRORED"])
    bench.log.info("%d marked and %d errored discards", marked, errored)
    if marked != 2 or errored != 1:
        bench.error(f"{marked} marked and {errored} errored discards, expected 2 and 1")
    bench.egress.p_drain = 1.0
    await bench.drain()
    bench.finish()


async def wait_pushed(bench, row, cls, count, limit=200):
    """Run until the checker holds count pushed packets of a crosspoint and class."""
    queue = bench.checker.queues[(row, cls)]
    for _ in range(limit):
        if len(queue) >= count:
            return list(queue)[:count]
        await bench.run(1)
    bench.error(f"{len(queue)} packets of row {row} class {cls} pushed, expected {count}")
    return list(queue) + [None] * (count - len(queue))


@cocotb.test()
async def os_timeout_stalled_egress(dut):
    bench = await start_bench(dut, 28, 30000)
    bench.egress = Egress(bench.rng, delay=6, p_drain=0.0)
    bench.feed = saturate_feed([2], MAX_WORDS, rows=[1], depth=2)
    bench.log.info("egress held, row 1 class 2 in progress without credit")
    await bench.run(100)
    bench.feed = None
    behind = bench.checker.queues[(1, 2)][1]

    # Queue two packets of row 0 class 1 behind the stalled packet
    bench.stubs[0].offer(1, 3, random_length(bench.rng, 3), 0)
    bench.stubs[0].offer(1, 2, random_length(bench.rng, 2), 0)
    first, second = await wait_pushed(bench, 0, 1, 2)
    await bench.run(20)
    if first is None or second is None:
        bench.finish()
    if first.tag == second.tag:
        bench.error("two queued packets share a tag")

    bench.log.info("timeout request for the packet behind the one in progress")
    bench.checker.timeouts = {(1, 2): behind.tag}
    await bench.run(50)
    if reason_count(bench, D["DISC_TIMEOUT"]):
        bench.error("discard of a packet of the crosspoint and class in progress")

    bench.log.info("timeout request for the next register of class 1")
    bench.checker.timeouts = {(0, 1): first.tag}
    await bench.run(50)
    if reason_count(bench, D["DISC_TIMEOUT"]) != 1:
        bench.error(f"{reason_count(bench, D['DISC_TIMEOUT'])} timeout discards, expected 1")

    bench.log.info("timeout request for the packet that moved up behind it")
    bench.checker.timeouts = {(0, 1): second.tag}
    await bench.run(50)
    if reason_count(bench, D["DISC_TIMEOUT"]) != 2:
        bench.error(f"{reason_count(bench, D['DISC_TIMEOUT'])} timeout discards, expected 2")
    if bench.checker.queues[(0, 1)]:
        bench.error("packets of row 0 class 1 left after their timeouts")

    bench.checker.timeouts = {}
    bench.egress.p_drain = 1.0
    await bench.drain()
    if reason_count(bench, D["DISC_TIMEOUT"]) != 2:
        bench.error("timeout discard after the requests were withdrawn")
    bench.finish()


@cocotb.test()
async def os_timeout_chosen_class0(dut):
    bench = await start_bench(dut, 29, 30000)
    bench.egress = Egress(bench.rng, delay=6, p_drain=0.0)
    depth = D["EG_FIFO_DEPTH"]
    bench.log.info("egress held, %d words use up the egress credit", depth)
    bench.stubs[2].offer(3, depth // 2, random_length(bench.rng, depth // 2), 0)
    bench.stubs[2].offer(3, depth - depth // 2, random_length(bench.rng, depth - depth // 2), 0)
    await bench.run(100)
    if bench.checker.packets_done != 2 or bench.checker.reads != depth:
        bench.error(f"{bench.checker.reads} reads before the stall, expected {depth}")

    # Queue one head per class in row 0, class 0 becomes the candidate
    heads = {}
    for cls in range(CLASSES):
        bench.stubs[0].offer(cls, 2, random_length(bench.rng, 2), 0)
    for cls in range(CLASSES):
        heads[cls] = (await wait_pushed(bench, 0, cls, 1))[0]
    await bench.run(20)
    if None in heads.values():
        bench.finish()

    bench.log.info("timeout requests for the head of every class of row 0")
    bench.checker.timeouts = {(0, cls): packet.tag for cls, packet in heads.items()}
    await bench.run(100)
    timed_out = reason_count(bench, D["DISC_TIMEOUT"])
    if timed_out != CLASSES - 1:
        bench.error(f"{timed_out} timeout discards, expected {CLASSES - 1}")
    if len(bench.checker.queues[(0, 0)]) != 1:
        bench.error("the chosen class 0 packet was discarded")

    bench.checker.timeouts = {}
    bench.egress.p_drain = 1.0
    await bench.drain()
    if bench.checker.packets_done != 3:
        bench.error(f"{bench.checker.packets_done} packets sent, expected 3")
    bench.finish()


async def wait_timeouts(bench, keys, limit):
    """Run until the heads named in the timeout requests are discarded; return the cycles taken."""
    start = bench.cycle
    pending = set(keys)
    while pending and bench.cycle - start <= limit + 50:
        await bench.run(1)
        for key in list(pending):
            queue = bench.checker.queues[key]
            if not queue or queue[0].tag != bench.checker.timeouts[key]:
                pending.discard(key)
                del bench.checker.timeouts[key]
    if pending:
        bench.error(f"{len(pending)} timed-out heads left after {bench.cycle - start} cycles")
    return bench.cycle - start


@cocotb.test()
async def os_timeout_limit(dut):
    bench = await start_bench(dut, 30, 60000)
    rng = bench.rng
    bench.egress = LinkEgress(rng)
    bench.feed = saturate_feed([0], MAX_WORDS, depth=3)
    shared = list(range(1, CLASSES))
    bench.log.info("class 0 saturates the output at link rate")
    await bench.run(500)
    for stub in bench.stubs:
        for cls in shared:
            stub.offer(cls, 2, random_length(rng, 2), 0)
    bench.log.info("one head of classes %s per row behind class 0", shared)
    await bench.run(1000)

    # Class 0 is strict, so a shared head leaves only in a gap of class 0
    keys = [(row, cls) for row in range(bench.rows) for cls in shared]
    keys = [key for key in keys if len(bench.checker.queues[key]) == 1]
    bench.log.info("%d heads waiting", len(keys))
    if len(keys) < bench.rows * len(shared) // 2:
        bench.error(f"only {len(keys)} heads waiting behind class 0")
        bench.finish()
    start = bench.cycle
    await bench.run(1000)
    rate = bench.rate(start, 1000)
    bench.log.info("read rate %.3f per cycle", rate)
    if rate < 0.85:
        bench.error(f"read rate {rate:.3f} per cycle, expected the link rate")

    bench.log.info("timeout requests for one head at a time")
    singles = rng.sample(keys, 8)
    for key in singles:
        await bench.run(rng.randrange(1, 40))
        bench.checker.timeouts = {key: bench.checker.queues[key][0].tag}
        taken = await wait_timeouts(bench, [key], TIMEOUT_LIMIT)
        bench.log.info("head %s discarded %d cycles after the request, limit %d", key, taken, TIMEOUT_LIMIT)
        if taken > TIMEOUT_LIMIT:
            bench.error(f"timeout discard took {taken} cycles, limit {TIMEOUT_LIMIT}")

    rest = [key for key in keys if key not in singles]
    limit = TIMEOUT_LIMIT + TIMEOUT_LIMIT_EACH * (len(rest) - 1)
    bench.log.info("timeout requests for the other %d heads", len(rest))
    bench.checker.timeouts = {key: bench.checker.queues[key][0].tag for key in rest}
    taken = await wait_timeouts(bench, rest, limit)
    bench.log.info("last discarded %d cycles after the requests, limit %d", taken, limit)
    if taken > limit:
        bench.error(f"{len(rest)} timeout discards took {taken} cycles, limit {limit}")
    if reason_count(bench, D["DISC_TIMEOUT"]) != len(keys):
        bench.error(f"{reason_count(bench, D['DISC_TIMEOUT'])} timeout discards, expected {len(keys)}")

    bench.feed = None
    await bench.drain()
    bench.finish()


def gang_feed(classes, load=0.9, p_mark=0.1, p_short=0.0, max_words=MAX_WORDS, limit=4, rows=None):
    """Offer packets at a load in packet words per cycle, sized for the column's role."""

    def feed(bench):
        rng = bench.rng
        sources = rows if rows is not None else bench.sources()
        p_load = load / (len(sources) * (1 + max_words) / 2)
        for row in sources:
            stub = bench.stubs[row]
            if rng.random() >= p_load:
                continue
            cls = rng.choice(classes)
            if stub.backlog(cls) >= limit:
                continue
            words = rng.randint(1, max_words)
            bench.offer_words(stub, cls, words, int(rng.random() < p_mark), p_short)

    return feed


def gang_rows(groups):
    return {LANES * group + lane for group in groups for lane in range(LANES)}


class ReadCount:
    """Counts the reads of each row and the beats that carry pads."""

    def __init__(self, bench):
        self.bench = bench
        self.rows = [0] * bench.rows
        self.pads = {}

    def watch(self):
        dut = self.bench.dut
        sel = get(dut.m_cmd_sel)
        if sel and get(dut.m_meta_valid):
            self.rows[sel.bit_length() - 1] += 1
            pad = get(dut.m_cmd_lane_pad)
            if pad:
                self.pads[pad] = self.pads.get(pad, 0) + 1


async def run_counted(bench, count, cycles):
    for _ in range(cycles):
        count.watch()
        await bench.run(1)


async def finish_packet(bench, count, limit=100):
    """Run until no packet is in progress, so that the scheduler waits at a packet boundary."""
    for _ in range(limit):
        if bench.checker.current is None:
            return
        count.watch()
        await bench.run(1)
    bench.error(f"{bench.checker.current} still in progress after {limit} cycles")


def gang_groups(dut):
    return [1, len(dut.m_cmd_sel) // LANES - 1]


def gang_sources(bench):
    """Return the gang leaders and four port rows, so that the gangs carry much of the load."""
    leaders = sorted(row for row in bench.row_gang if row % LANES == 0)
    ports = [row for row in bench.sources() if row not in bench.row_gang]
    return leaders + ports[:: max(1, len(ports) // 4)][:4]


@cocotb.test()
async def os_gang_input_rows(dut):
    groups = gang_groups(dut)
    bench = await start_bench(
        dut, 31, 40000, ct_enable=1, threshold=3, p_gap=0.3, row_gang=gang_rows(groups)
    )
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.8)
    sources = gang_sources(bench)
    bench.feed = gang_feed([0, 1, 2, 3], load=0.9, p_mark=0.1, p_short=0.1, rows=sources)
    bench.log.info("input gangs of groups %s in a port column, cut-through at 3 words", groups)
    count = ReadCount(bench)
    await run_counted(bench, count, 5000)
    await bench.drain()
    for group in groups:
        lead = LANES * group
        lanes = count.rows[lead : lead + LANES]
        early = bench.checker.incomplete_rows.get(lead, 0)
        bench.log.info("gang %d: reads per row %s, %d cut-through pushes", lead, lanes, early)
        if min(lanes) < 50:
            bench.error(f"rows of gang {lead} read {lanes} times, expected every row in turn")
        if early < 10:
            bench.error(f"only {early} cut-through pushes from gang {lead}")
    bench.finish()


@cocotb.test()
async def os_gang_input_discards(dut):
    groups = gang_groups(dut)
    bench = await start_bench(
        dut, 32, 40000, ct_enable=1, threshold=2, p_gap=0.3, row_gang=gang_rows(groups)
    )
    lead = LANES * groups[0]
    bench.egress = Egress(bench.rng, delay=10, p_drain=0.8)
    bench.feed = gang_feed([0, 1, 2, 3], load=0.9, p_mark=0.2, rows=gang_sources(bench))
    bench.log.info("input gangs of groups %s with marked packets", groups)
    await bench.run(1000)

    bench.log.info("drain with discard of gang %d, all four rows", lead)
    bench.checker.row_discard = set(range(lead, lead + LANES))
    bench.checker.row_discard_cycle = bench.cycle
    await bench.run(1500)
    drained = reason_count(bench, D["DISC_DRAIN"])
    bench.log.info("%d drain discards", drained)
    if drained < 10:
        bench.error(f"only {drained} packets of gang {lead} discarded for the drain")
    bench.checker.row_discard = set()
    marked = reason_count(bench, D["DISC_MARKED"])
    if marked < 20:
        bench.error(f"only {marked} marked packets discarded")

    bench.feed = None
    await bench.drain()
    bench.log.info("egress held with row 0 in progress, then a timeout of gang %d's head", lead)
    bench.egress.p_drain = 0.0
    bench.feed = saturate_feed([0], MAX_WORDS, rows=[0], depth=2)
    await bench.run(100)
    bench.feed = None
    bench.stubs[lead].offer(2, 7, random_length(bench.rng, 7), 0)
    head = (await wait_pushed(bench, lead, 2, 1))[0]
    await bench.run(20)
    if head is not None:
        bench.checker.timeouts = {(lead, 2): head.tag}
        await bench.run(100)
        if reason_count(bench, D["DISC_TIMEOUT"]) != 1:
            bench.error(f"{reason_count(bench, D['DISC_TIMEOUT'])} timeout discards, expected 1")
        bench.checker.timeouts = {}
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_gang_output_leader(dut):
    groups = gang_groups(dut)
    bench = await start_bench(
        dut,
        33,
        60000,
        ct_enable=1,
        threshold=1,
        p_gap=0.3,
        row_gang=gang_rows(groups),
        col_gang=True,
        col_lane=0,
    )
    rng = bench.rng
    bench.egress = Egress(rng, delay=8, p_drain=0.9)
    bench.lane_egress = [Egress(rng, delay=8, p_drain=p) for p in (0.8, 0.95, 0.7)]
    bench.feed = gang_feed([0, 1, 2, 3], load=0.9, p_mark=0.05, p_short=0.05)
    bench.log.info("output gang leader, input gangs of groups %s, lanes drained unevenly", groups)
    count = ReadCount(bench)
    await run_counted(bench, count, 3000)

    # Hold one lane at a time while the others drain
    for lane in range(LANES):
        egresses = [bench.egress] + bench.lane_egress
        held = egresses[lane]
        saved = held.p_drain
        held.p_drain = 0.0
        bench.log.info("lane %d held", lane)
        reads = bench.checker.reads
        await run_counted(bench, count, 400)
        await finish_packet(bench, count)
        room = bench.checker.lane_room(lane)
        shares = bench.checker.waiting_shares()
        bench.log.info(
            "lane %d: room for %d beats, %d beats while held, waiting shares %s",
            lane,
            room,
            bench.checker.reads - reads,
            sorted(set(shares)),
        )
        # The lane fills until the next packet's share no longer fits
        if not shares:
            bench.error(f"nothing waiting while lane {lane} was held")
        elif room >= max(shares):
            bench.error(f"lane {lane} held with room for {room} beats, every waiting share fits")
        held.p_drain = saved
        await run_counted(bench, count, 300)
    await bench.drain()

    ports = [row for row in bench.sources() if row not in bench.row_gang]
    early_ports = sum(bench.checker.incomplete_rows.get(row, 0) for row in ports)
    early_gangs = sum(bench.checker.incomplete_rows.get(LANES * group, 0) for group in groups)
    bench.log.info(
        "pad beats %s, early pushes from ports %d and gangs %d", count.pads, early_ports, early_gangs
    )
    for pad in (0x8, 0xC, 0xE):
        if count.pads.get(pad, 0) < 20:
            bench.error(f"only {count.pads.get(pad, 0)} last beats with pad lanes {pad:#x}")
    if early_ports < 20:
        bench.error(f"only {early_ports} early pushes from port rows, store-and-forward not exercised")
    if early_gangs < 20:
        bench.error(f"only {early_gangs} cut-through pushes from input gangs")
    bench.finish()


@cocotb.test()
async def os_gang_output_disable(dut):
    lead = LANES
    bench = await start_bench(
        dut, 34, 30000, ct_enable=1, threshold=1, row_gang=gang_rows([1]), col_gang=True, col_lane=0
    )
    rng = bench.rng
    checker = bench.checker
    depth = D["EG_FIFO_DEPTH"]
    disabled = D["DISC_DISABLED"]
    bench.egress = Egress(rng, delay=6, p_drain=1.0)
    bench.lane_egress = [Egress(rng, delay=6, p_drain=p) for p in (1.0, 0.0, 1.0)]
    held = bench.lane_egress[1]
    row = 2
    beats = gang_beats(MAX_WORDS)

    # Fill lane 2 with whole packets
    for _ in range(8):
        bench.offer_words(bench.stubs[row], 0, MAX_WORDS, 0)
    bench.log.info("output gang with lane 2 held, %d-beat packets from port row %d", beats, row)
    await bench.run(200)
    expected = depth - depth % beats
    bench.log.info("%d beats read, lane 2 has room for %d", checker.reads, checker.lane_room(2))
    if checker.reads != expected:
        bench.error(f"{checker.reads} beats read with lane 2 held, expected {expected}")

    # Disable with no packet in progress
    bench.log.info("output disabled, lane 2 still held")
    checker.disabled_since = bench.cycle
    await bench.run(STUCK_CYCLES + 100)
    owed = 8 - expected // beats
    bench.log.info("%d discards for the disable", reason_count(bench, disabled))
    if checker.reads != expected:
        bench.error(f"{checker.reads - expected} beats read after the disable")
    if reason_count(bench, disabled) != owed:
        bench.error(f"{reason_count(bench, disabled)} packets discarded, expected {owed}")
    if checker.pending():
        bench.error(f"{checker.pending()} packets left on the disabled output")

    # Start a packet of the input gang whose later beats are not written yet
    bench.log.info("lane 2 released and output enabled")
    held.p_drain = 1.0
    checker.disabled_since = None
    await bench.run(50)
    held.p_drain = 0.0
    writer = bench.stubs[lead]
    writer.p_gap = 1.0
    bench.offer_words(writer, 0, MAX_WORDS, 0)
    reads = checker.reads
    for _ in range(100):
        if checker.current is not None:
            break
        await bench.run(1)
    started = checker.current
    if started is None or started.row != lead:
        bench.error(f"no packet of gang {lead} in progress, current {started}")
        bench.finish()
    bench.log.info("%s started with beat 0 only written, lane 2 held", started)
    for _ in range(4):
        bench.offer_words(bench.stubs[row], 0, MAX_WORDS, 0)
    await wait_pushed(bench, row, 0, 4)

    # Disable inside the packet, then finish writing it
    bench.log.info("output disabled inside the packet")
    checker.disabled_since = bench.cycle
    discards = reason_count(bench, disabled)
    await bench.run(STUCK_CYCLES + 100)
    if started.read_next != 1:
        bench.error(f"{started.read_next} beats of {started} read before its data, expected 1")
    bench.log.info("rest of the packet written")
    writer.p_gap = 0.0
    await bench.run(100)
    bench.log.info(
        "%d beats of the started packet read, %d discards",
        checker.reads - reads,
        reason_count(bench, disabled) - discards,
    )
    if started.read_next != beats or checker.reads - reads != beats:
        bench.error(f"{checker.reads - reads} beats read of the started packet, expected {beats}")
    if reason_count(bench, disabled) - discards != 4:
        bench.error(f"{reason_count(bench, disabled) - discards} packets discarded, expected 4")
    if checker.pending():
        bench.error(f"{checker.pending()} packets left on the disabled output")

    # Back to traffic
    bench.log.info("lane 2 released and output enabled")
    held.p_drain = 1.0
    checker.disabled_since = None
    bench.feed = gang_feed([0], load=0.5, rows=[0, lead])
    await bench.run(500)
    bench.feed = None
    await bench.drain()
    bench.finish()


@cocotb.test()
async def os_gang_member_idle(dut):
    bench = await start_bench(dut, 35, 30000, col_gang=True, col_lane=2)
    bench.log.info("gang member column, its reader returning credits to the leader")
    # A member's reader returns credits only for beats of the leader, which
    # cannot reach it in the first cycles after reset
    await bench.run(2)
    bench.spurious_returns = True
    await bench.run(500)
    if bench.checker.commands:
        bench.error(f"{bench.checker.commands} commands from a gang member")
    bench.spurious_returns = False

    bench.log.info("column back to a port, egress held")
    bench.col_gang = False
    bench.col_lane = 0
    bench.configure()
    bench.checker = bench.new_checker()
    bench.egress = Egress(bench.rng, delay=6, p_drain=0.0)
    await bench.run(5)
    bench.feed = random_feed([0], load=1.0, p_mark=0.0)
    await bench.run(400)
    if bench.checker.reads != D["EG_FIFO_DEPTH"]:
        bench.error(f"{bench.checker.reads} reads with egress held, expected {D['EG_FIFO_DEPTH']}")
    bench.feed = None
    await bench.drain()
    bench.finish()
