# Crosspoint unit tests

import os
import random
from collections import deque

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject

from unit_bench import Bench, get
from unit_defs import D, encode_descriptor, encode_word, field, pack, secded_check
from xpoint_model import RD_LAT, TICK, WIN_DEPTH, XpointModel

CLASSES = D["CLASSES"]
MAX_WORDS = D["MAX_WORDS"]
OP_READ = D["OP_READ"]
OP_DISCARD = D["OP_DISCARD"]
MODE_ONE = D["MODE_ONE"]
MODE_FOUR = D["MODE_FOUR"]
ZERO_CODE = encode_word(0)

# The macro build keeps each RAM in 64-bit register-file macros
MACROS = os.environ.get("MCQ_RAM_BUILD") == "macros"
MACRO_W = 64


def unpack(value, width, count):
    return [field(value, index, width) for index in range(count)]


# Cycles from a departure pulse to the adapter's next use of the space
CREDIT_RETURN_DELAY = D["DEP_STAGES"] + D["ROW_STAGES"]


class RowPacket:
    def __init__(self, cls, declared, units, mark, stamp, words):
        self.cls = cls
        self.declared = declared
        self.units = units
        self.mark = mark
        self.stamp = stamp
        self.stamped = 0
        self.words = words


class RowSource:
    """Fabric adapter and ingress stand-in: sends only what the region can take."""

    def __init__(self, bench, sizes, classes, **options):
        self.bench = bench
        self.rng = bench.rng
        self.free = list(sizes)
        self.classes = classes
        self.p_packet = options.get("p_packet", 0.6)
        self.p_gap = options.get("p_gap", 0.15)
        self.p_sel = options.get("p_sel", 0.85)
        self.p_mark = options.get("p_mark", 0.08)
        self.p_error = options.get("p_error", 0.08)
        self.p_short = options.get("p_short", 0.05)
        self.min_words = options.get("min_words", 1)
        self.max_words = options.get("max_words", MAX_WORDS)
        self.enabled = True
        self.queue = deque()
        self.returns = deque()
        self.sent = 0

    def random_packet(self):
        rng = self.rng
        declared = rng.randint(self.min_words, self.max_words)
        if declared == 1:
            length = D["MIN_BYTES"]
        else:
            length = rng.randrange(32 * (declared - 1) + 4, 32 * declared + 1, 4)
        units = length // 4
        mark = int(rng.random() < self.p_mark)
        cls = rng.choice(self.classes)
        count = declared
        error = int(rng.random() < self.p_error)
        filler = False
        if declared > 1 and rng.random() < self.p_short:
            count = rng.randint(1, declared - 1)
            error = 1
            filler = rng.random() < 0.5
        words = []
        for index in range(count):
            code = encode_word(rng.getrandbits(D["WORD_W"]))
            last = index == count - 1
            if last and filler:
                code = ZERO_CODE
            words.append((index == 0, last, code, error if last else rng.getrandbits(1)))
        packet = RowPacket(cls, declared, units, mark, rng.getrandbits(D["TIME_W"]), words)
        packet.stamped = rng.getrandbits(1)
        return packet

    def refill(self):
        while self.returns and self.returns[0][0] <= self.bench.cycle:
            packet = self.returns.popleft()[1]
            self.free[packet.cls] += packet.declared
        if self.queue or not self.enabled or self.rng.random() >= self.p_packet:
            return
        packet = self.random_packet()
        selected = self.rng.random() < self.p_sel
        if selected:
            if packet.declared > self.free[packet.cls]:
                return
            self.free[packet.cls] -= packet.declared
        self.sent += 1
        for word in packet.words:
            self.queue.append((packet, selected, word))

    def next_word(self):
        self.refill()
        if not self.queue:
            return None
        packet, selected, word = self.queue[0]
        if not word[0] and self.rng.random() < self.p_gap:
            return None
        self.queue.popleft()
        return packet, selected, word

    def departed(self, packet):
        self.returns.append((self.bench.cycle + CREDIT_RETURN_DELAY, packet))

    def idle(self):
        return not self.queue


class TbColumn:
    """Column stand-in that reads and discards what the crosspoint pushes."""

    def __init__(self, bench, p_command=0.7):
        self.bench = bench
        self.rng = bench.rng
        self.p_command = p_command
        self.queues = [deque() for _ in range(CLASSES)]
        self.export = (0, 0, 0, 0, 0)
        self.timeout = (0, [0] * CLASSES)
        self.timeout_discards = 0
        self.served = range(CLASSES)
        self.honour_timeouts = False

    def pushed(self, packet, words, mark, complete):
        entry = {
            "packet": packet,
            "tag": packet.tag,
            "words": words,
            "mark": mark,
            "final": words if complete else None,
            "seen": words if complete else 0,
            "next": 0,
        }
        self.queues[packet.cls].append(entry)

    def observe_export(self, open_valid, open_tag, open_words, done_tag, done_words):
        for queue in self.queues:
            for entry in queue:
                if entry["final"] is not None:
                    continue
                if done_words and done_tag == entry["tag"]:
                    entry["final"] = done_words
                    entry["seen"] = done_words
                    if entry["next"] >= done_words:
                        self.bench.error(
                            f"tag {entry['tag']} ended at {done_words} words after "
                            f"{entry['next']} were shown open and read without last"
                        )
                elif open_valid and open_tag == entry["tag"]:
                    entry["seen"] = max(entry["seen"], open_words)

    def ready(self, entry):
        return entry["mark"] or entry["next"] < entry["seen"]

    def timeout_command(self):
        valid, tags = self.timeout
        if not self.honour_timeouts:
            return None
        for cls in range(CLASSES):
            if not (valid >> cls) & 1 or not self.queues[cls]:
                continue
            entry = self.queues[cls][0]
            if entry["tag"] != tags[cls] or entry["next"] or entry["final"] is None:
                continue
            self.queues[cls].popleft()
            self.timeout_discards += 1
            return (OP_DISCARD, cls, 1, 1, entry["final"])
        return None

    def next_command(self):
        command = self.timeout_command()
        if command is not None:
            return command
        if self.rng.random() >= self.p_command:
            return None
        choices = [
            cls for cls in self.served if self.queues[cls] and self.ready(self.queues[cls][0])
        ]
        if not choices:
            return None
        cls = self.rng.choice(choices)
        entry = self.queues[cls][0]
        if entry["mark"]:
            self.queues[cls].popleft()
            return (OP_DISCARD, cls, 1, 1, entry["words"])
        index = entry["next"]
        entry["next"] += 1
        last = entry["final"] is not None and entry["next"] == entry["final"]
        if last:
            self.queues[cls].popleft()
        return (OP_READ, cls, int(index == 0), int(last), entry["words"])

    def idle(self):
        return not any(self.queues)


class XpointBench(Bench):
    def __init__(self, dut, seed, max_cycles, mode, bases, sizes, ct_enable=0, threshold=1):
        super().__init__(dut, seed, max_cycles)
        self.model = XpointModel(self)
        self.model.bases = list(bases)
        self.model.sizes = list(sizes)
        self.model.ct_enable = ct_enable
        self.model.ct_threshold = threshold
        self.mode = mode
        self.ct_enable = ct_enable
        self.threshold = threshold
        self.source = None
        self.column = None
        self.in_reset = False
        self.check_reads = True
        self.stored_history = deque(maxlen=6)
        self.push_cycles = []
        self.incomplete_pushes = 0
        self.ecc_events = None
        self.extra_row = None
        self.extra_command = None
        self.check_empty = True
        self.tick_period = None
        self.tick_phase = 0
        self.tick_rng = random.Random(seed + 1)
        self.inject_done = []
        self.gang = (0, 0, 0, 0)
        self.export_hold = 0
        # Age ticks come at random, far more often than every 2^22 cycles, so that
        # packets are held across zero, one, two or more of them
        self.age_tick_level = 0.06
        self.age_ticks = 0
        self.age_rng = random.Random(seed + 2)
        window = os.environ.get("UNIT_TRACE", "")
        self.trace_window = tuple(int(x) for x in window.split(":")) if window else (0, -1)

    def trace(self, text):
        if self.trace_window[0] <= self.cycle <= self.trace_window[1]:
            self.log.info("trace %d: %s", self.cycle, text)

    def configure(self):
        dut = self.dut
        dut.cfg_mode.value = self.mode
        dut.cfg_base.value = pack(self.model.bases, D["XP_ADDR_W"])
        dut.cfg_size.value = pack(self.model.sizes, D["XP_USED_W"])
        dut.cfg_ct_enable.value = self.ct_enable
        dut.cfg_ct_threshold.value = self.threshold
        dut.s_apply.value = 0
        dut.s_drain_discard.value = 0
        dut.s_hol_tick.value = 0
        dut.s_age_tick.value = 0
        dut.cfg_hol_timeout.value = self.model.hol_timeout
        dut.cfg_mark_enable.value = self.model.mark_enable
        dut.cfg_mark_threshold.value = pack(self.model.mark_thresholds, D["MARK_THR_W"])
        dut.s_inject_arm.value = 0
        dut.s_inject_target.value = 0
        dut.s_inject_lane.value = 0
        dut.s_inject_double.value = 0
        dut.s_inject_generation.value = 0
        row_gang, row_lane, col_gang, col_lane = self.gang
        self.model.set_gang(row_gang, row_lane, col_gang, col_lane)
        dut.cfg_row_gang.value = row_gang
        dut.cfg_row_lane.value = row_lane
        dut.cfg_col_gang.value = col_gang
        dut.cfg_col_lane.value = col_lane
        dut.s_set_clear.value = 0

    def drive_row_idle(self):
        dut = self.dut
        rng = self.rng
        dut.s_row_valid.value = 0
        dut.s_row_sel.value = rng.getrandbits(1)
        dut.s_row_first.value = rng.getrandbits(1)
        dut.s_row_last.value = rng.getrandbits(1)
        dut.s_row_data.value = rng.getrandbits(D["CODE_W"])
        dut.s_row_class.value = rng.getrandbits(D["CLASS_W"])
        dut.s_row_words.value = rng.getrandbits(D["WORDS_W"])
        dut.s_row_units.value = rng.getrandbits(D["UNITS_W"])
        dut.s_row_mark.value = rng.getrandbits(1)
        dut.s_row_error.value = rng.getrandbits(1)
        dut.s_row_stamp.value = rng.getrandbits(D["TIME_W"])
        dut.s_row_stamped.value = rng.getrandbits(1)
        dut.s_row_beat_first.value = rng.getrandbits(1)
        dut.s_row_beat_last.value = rng.getrandbits(1)
        dut.s_row_beats.value = rng.getrandbits(2)

    def drive_row(self, packet, selected, word):
        if isinstance(packet, GangPacket):
            return self.drive_slice_row(packet, selected, word)
        dut = self.dut
        first, last, code, error = word
        self.trace(
            f"row sel={int(selected)} first={int(first)} last={int(last)} class={packet.cls} "
            f"words={packet.declared} mark={packet.mark} error={error}"
        )
        dut.s_row_valid.value = 1
        dut.s_row_sel.value = int(selected)
        dut.s_row_first.value = int(first)
        dut.s_row_last.value = int(last)
        dut.s_row_data.value = code
        dut.s_row_class.value = packet.cls
        dut.s_row_words.value = packet.declared
        dut.s_row_units.value = packet.units
        dut.s_row_mark.value = packet.mark
        dut.s_row_error.value = error
        dut.s_row_stamp.value = packet.stamp if first else self.rng.getrandbits(D["TIME_W"])
        dut.s_row_stamped.value = packet.stamped if first else self.rng.getrandbits(1)
        # A port crosspoint ignores the beat flags
        dut.s_row_beat_first.value = self.rng.getrandbits(1)
        dut.s_row_beat_last.value = self.rng.getrandbits(1)
        dut.s_row_beats.value = self.rng.getrandbits(2)
        if selected and not self.in_reset:
            return self.model.row_word(
                self.cycle,
                first,
                last,
                code,
                packet.cls,
                packet.declared,
                packet.units,
                packet.mark,
                error,
                packet.stamp,
                packet.stamped,
            )
        return None

    def drive_slice_row(self, packet, selected, word):
        dut = self.dut
        here, beat_first, beat_last, row_first, row_last, code, error = word
        taken = int(selected and here)
        self.trace(
            f"slice row sel={taken} beat first/last={beat_first}/{beat_last} "
            f"row last={row_last} class={packet.cls} words={packet.packet_words} error={error}"
        )
        dut.s_row_valid.value = 1
        dut.s_row_sel.value = taken
        dut.s_row_first.value = row_first
        dut.s_row_last.value = row_last
        dut.s_row_data.value = code
        dut.s_row_class.value = packet.cls
        dut.s_row_words.value = packet.packet_words
        dut.s_row_units.value = packet.units
        dut.s_row_mark.value = packet.mark
        dut.s_row_error.value = error
        dut.s_row_stamp.value = packet.stamp
        dut.s_row_stamped.value = packet.stamped
        dut.s_row_beat_first.value = beat_first
        dut.s_row_beat_last.value = beat_last
        dut.s_row_beats.value = packet.beats
        if self.in_reset:
            return None
        slice_packet = self.model.slice_word(
            self.cycle, taken, beat_first, beat_last, row_last, code, packet.cls, packet.beats,
            packet.units, packet.mark, error, packet.stamp, packet.stamped
        )
        if slice_packet is not None and slice_packet.open_cycle == self.cycle:
            if isinstance(self.column, SliceColumn):
                self.column.opened(slice_packet)
        return slice_packet

    def drive_command(self, command):
        dut = self.dut
        if command is None:
            dut.s_cmd_valid.value = 0
            dut.s_cmd_op.value = self.rng.getrandbits(1)
            dut.s_cmd_class.value = self.rng.getrandbits(D["CLASS_W"])
            dut.s_cmd_first.value = self.rng.getrandbits(1)
            dut.s_cmd_last.value = self.rng.getrandbits(1)
            dut.s_cmd_words.value = self.rng.getrandbits(D["WORDS_W"])
            dut.s_cmd_free.value = 0
            return
        op, cls, first, last, words = command[:5]
        if len(command) > 5:
            valid, free = command[5:]
        else:
            valid, free = 1, int(bool(last) or op == OP_DISCARD)
        self.trace(
            f"command valid={valid} free={free} op={op} class={cls} first={first} last={last} "
            f"words={words}"
        )
        dut.s_cmd_valid.value = valid
        dut.s_cmd_op.value = op
        dut.s_cmd_class.value = cls
        dut.s_cmd_first.value = first
        dut.s_cmd_last.value = last
        dut.s_cmd_words.value = words
        dut.s_cmd_free.value = free
        if not self.in_reset and (valid or free):
            self.model.command(self.cycle, op, cls, first, last, words, valid, free)

    async def reset(self, cycles=4):
        self.in_reset = True
        self.dut.rst.value = 1
        self.dut.s_age_tick.value = 0
        for _ in range(cycles):
            self.drive_row_idle()
            self.drive_command(None)
            await self.step()
        self.dut.rst.value = 0
        self.in_reset = False

    def sample(self):
        dut = self.dut
        model = self.model
        cycle = self.cycle
        if self.check_reads:
            model.check_read(cycle, get(dut.m_rd_valid), get(dut.m_rd_data))

        dep_valid = get(dut.m_dep_valid)
        if dep_valid:
            self.trace(f"departure class={get(dut.m_dep_class)}")
        if get(dut.m_evt_credit_viol):
            self.trace("credit violation")
        before = len(model.expect_dep)
        head = model.expect_dep[0][2] if model.expect_dep else None
        model.check_departure(cycle, dep_valid, get(dut.m_dep_class))
        if dep_valid and head is not None and len(model.expect_dep) < before and self.source:
            self.source.departed(head)

        model.check_violation(cycle, get(dut.m_evt_credit_viol))
        corrected = get(dut.m_evt_desc_corr)
        uncorrectable = get(dut.m_evt_desc_uncorr)
        if corrected or uncorrectable:
            if self.ecc_events is None:
                self.error("descriptor ECC event with no error injected")
            else:
                self.ecc_events.append((cycle, corrected, uncorrectable))

        if get(dut.m_push_valid):
            cls = get(dut.m_push_class)
            words = get(dut.m_push_words)
            mark = get(dut.m_push_mark)
            complete = get(dut.m_push_complete)
            self.trace(
                f"push class={cls} tag={get(dut.m_push_tag)} words={words} mark={mark} "
                f"complete={complete}"
            )
            packet = model.push(
                cycle, cls, get(dut.m_push_tag), words, get(dut.m_push_units), mark, complete
            )
            self.push_cycles.append(cycle)
            self.incomplete_pushes += 0 if complete else 1
            if packet is not None and self.column is not None:
                self.column.pushed(packet, words, mark, complete)

        export = (
            get(dut.m_prog_open_valid),
            get(dut.m_prog_open_tag),
            get(dut.m_prog_open_words),
            get(dut.m_prog_done_tag),
            get(dut.m_prog_done_words),
        )
        if cycle >= self.export_hold:
            model.check_export(cycle, *export)
        if self.column is not None:
            self.column.observe_export(*export)

        timeout = (get(dut.m_tmo_valid), unpack(get(dut.m_tmo_tag), D["TAG_W"], CLASSES))
        model.check_timeout(cycle, *timeout)
        if self.column is not None:
            self.column.timeout = timeout
        if get(dut.m_inject_done):
            self.inject_done.append(cycle)

        self.stored_history.append(model.stored())
        empty = get(dut.m_empty)
        if self.check_empty and len(self.stored_history) == self.stored_history.maxlen:
            if min(self.stored_history) > 0 and empty:
                self.error(f"m_empty asserted with {model.stored()} words stored")
            if max(self.stored_history) == 0 and not empty:
                self.error("m_empty low with nothing stored")

    async def run(self, cycles, source_on=True):
        for _ in range(cycles):
            self.sample()
            if self.tick_period:
                tick = (self.cycle - self.tick_phase) % self.tick_period == 0
            else:
                tick = self.tick_rng.getrandbits(1)
            self.dut.s_hol_tick.value = int(tick)
            age_tick = self.age_rng.random() < self.age_tick_level
            self.dut.s_age_tick.value = int(age_tick)
            if age_tick and not self.in_reset:
                self.model.age_tick()
                self.age_ticks += 1
            self.source.enabled = source_on
            if self.extra_row is not None:
                item, self.extra_row = self.extra_row, None
            else:
                item = self.source.next_word()
            if item is None:
                self.drive_row_idle()
            else:
                self.drive_row(*item)
            if self.extra_command is not None:
                command, self.extra_command = self.extra_command, None
            else:
                command = self.column.next_command()
            self.drive_command(command)
            await self.step()

    async def drain(self, limit=3000):
        self.log.info("draining at cycle %d", self.cycle)
        for _ in range(limit):
            await self.run(1, source_on=False)
            if self.source.idle() and self.column.idle() and self.model.stored() == 0:
                break
        await self.run(12, source_on=False)
        model = self.model
        if model.stored():
            self.error(f"{model.stored()} words still stored after drain")
        for cls, state in enumerate(model.classes):
            if state.packets:
                self.error(f"class {cls} still holds {list(state.packets)}")
        if model.expect_rd or model.expect_dep or model.expect_viol:
            self.error("expected reads, departures or violations left over")
        if not get(self.dut.m_empty):
            self.error("m_empty low after drain")
        self.log.info(
            "drained at cycle %d: %d age ticks, %d first words read, %d of them aged",
            self.cycle, self.age_ticks, model.first_reads, model.aged_reads,
        )


async def start_bench(dut, seed, max_cycles, mode, bases, sizes, **options):
    bench = XpointBench(dut, seed, max_cycles, mode, bases, sizes, **options)
    bench.configure()
    await bench.start()
    await bench.reset()
    return bench


FOUR_BASES = [0, 40, 64, 100]
FOUR_SIZES = [40, 24, 36, 28]


@cocotb.test()
async def xp_random_one_class(dut):
    bench = await start_bench(dut, 101, 30000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(bench, bench.model.sizes, [0])
    bench.column = TbColumn(bench, p_command=0.6)
    bench.log.info("running random one-class traffic")
    await bench.run(20000)
    await bench.drain()
    bench.log.info(
        "pushes %d departures %d packets sent %d",
        bench.model.pushes,
        bench.model.departures,
        bench.source.sent,
    )
    if bench.model.pushes < 300:
        bench.error(f"only {bench.model.pushes} pushes")
    bench.finish()


@cocotb.test()
async def xp_random_four_class(dut):
    bench = await start_bench(dut, 202, 30000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3])
    bench.column = TbColumn(bench, p_command=0.5)
    bench.log.info("running random four-class traffic")
    await bench.run(20000)
    await bench.drain()
    bench.log.info("pushes %d departures %d", bench.model.pushes, bench.model.departures)
    bench.finish()


@cocotb.test()
async def xp_cut_through(dut):
    bench = await start_bench(
        dut, 303, 30000, MODE_FOUR, FOUR_BASES, FOUR_SIZES, ct_enable=1, threshold=3
    )
    bench.source = RowSource(
        bench, FOUR_SIZES, [0, 1, 2, 3], p_gap=0.4, p_short=0.1, min_words=2, p_sel=0.95
    )
    bench.column = TbColumn(bench, p_command=0.9)
    bench.log.info("running cut-through traffic, threshold 3")
    await bench.run(15000)
    await bench.drain()
    bench.log.info("pushes %d, of them incomplete %d", bench.model.pushes, bench.incomplete_pushes)
    if bench.incomplete_pushes < 50:
        bench.error(f"only {bench.incomplete_pushes} cut-through pushes")
    bench.finish()


@cocotb.test()
async def xp_cut_through_threshold_one(dut):
    bench = await start_bench(
        dut, 304, 20000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0], ct_enable=1, threshold=1
    )
    bench.source = RowSource(bench, bench.model.sizes, [0], p_gap=0.5, p_short=0.1, p_sel=1.0)
    bench.column = TbColumn(bench, p_command=1.0)
    bench.log.info("running cut-through traffic, threshold 1")
    await bench.run(4000)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_window_credit(dut):
    bench = await start_bench(dut, 404, 5000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    bench.source = RowSource(
        bench, FOUR_SIZES, [0, 2], max_words=1, p_mark=0, p_error=0, p_sel=1.0, p_packet=1.0
    )
    bench.column = TbColumn(bench, p_command=0.0)
    bench.log.info("writing one-word packets with the column stalled")
    await bench.run(120)
    bench.source.enabled = False
    await bench.run(30, source_on=False)
    for cls in (0, 2):
        out = bench.model.classes[cls].outstanding
        if out != WIN_DEPTH:
            bench.error(f"class {cls}: {out} pushes outstanding, expected {WIN_DEPTH}")
    bench.log.info("returning credits one at a time")
    for _ in range(6):
        before = bench.model.pushes
        entry = bench.column.queues[0].popleft()
        bench.extra_command = (OP_READ, 0, 1, 1, entry["words"])
        await bench.run(20, source_on=False)
        if bench.model.pushes != before + 1:
            bench.error(f"{bench.model.pushes - before} pushes after one ending command")
    bench.column.p_command = 0.8
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_credit_violation(dut):
    bench = await start_bench(dut, 505, 5000, MODE_ONE, [0, 0, 0, 0], [32, 0, 0, 0])
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)

    async def send(declared):
        source.min_words = source.max_words = declared
        packet = source.random_packet()
        for word in packet.words:
            bench.extra_row = (packet, True, word)
            await bench.run(1, source_on=False)
        await bench.run(12, source_on=False)

    bench.log.info("filling a 32-word region with three 10-word packets")
    for _ in range(3):
        await send(10)
    bench.log.info("sending 3 words into 2 free words")
    await send(3)
    if bench.model.violations != 1:
        bench.error(f"{bench.model.violations} violation pulses, expected 1")
    bench.log.info("sending 2 words into 2 free words")
    await send(2)
    if bench.model.violations != 1:
        bench.error("a fitting packet raised a violation")
    if bench.model.next_tag != 4:
        bench.error("tag count off after a rejected packet")
    bench.column.p_command = 1.0
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_discard_frees(dut):
    bench = await start_bench(dut, 606, 8000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    source = RowSource(bench, [10**6] * 4, [0], p_mark=1.0, p_error=0, p_short=0)

    async def send(declared, mark):
        source.min_words = source.max_words = declared
        source.p_mark = mark
        packet = source.random_packet()
        for word in packet.words:
            bench.extra_row = (packet, True, word)
            await bench.run(1, source_on=False)

    bench.log.info("filling 128 words with marked and plain packets")
    for index in range(16):
        await send(8, 1.0 if index % 2 else 0.0)
    await bench.run(20, source_on=False)
    if bench.model.violations:
        bench.error("violation while filling exactly")
    bench.log.info("discarding and reading everything")
    bench.column.p_command = 1.0
    await bench.drain()
    bench.log.info("filling 128 words again, then one word more")
    bench.column.p_command = 0.0
    for _ in range(16):
        await send(8, 1.0)
    await bench.run(10, source_on=False)
    await send(1, 0.0)
    await bench.run(10, source_on=False)
    if bench.model.violations != 1:
        bench.error(f"{bench.model.violations} violations, expected 1 for the extra word")
    bench.column.p_command = 1.0
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_one_word_back_to_back(dut):
    bench = await start_bench(dut, 707, 5000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(
        bench, [128, 0, 0, 0], [0], max_words=1, p_mark=0, p_error=0, p_sel=1.0, p_packet=1.0
    )
    bench.column = TbColumn(bench, p_command=1.0)
    bench.log.info("streaming one-word packets with the column always ready")
    await bench.run(200)
    start = bench.cycle
    await bench.run(600)
    pushes = sum(1 for cycle in bench.push_cycles if cycle > start)
    rate = pushes / 600
    bench.log.info("push rate %.3f per cycle over 600 cycles", rate)
    if rate < 0.9:
        bench.error(f"push rate {rate:.3f} per cycle, expected at least 0.9")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_reset_mid_traffic(dut):
    bench = await start_bench(dut, 808, 20000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3])
    bench.column = TbColumn(bench, p_command=0.4)
    bench.log.info("random traffic, then reset in mid-traffic")
    await bench.run(1500)

    bench.in_reset = True
    bench.check_reads = False
    bench.dut.rst.value = 1
    for index in range(5):
        item = bench.source.next_word()
        if item is None:
            bench.drive_row_idle()
        else:
            bench.drive_row(*item)
        bench.drive_command((OP_READ, 0, 1, 1, 1))
        await bench.step()
        if index > 0:
            for name in ("m_push_valid", "m_dep_valid", "m_rd_valid", "m_evt_credit_viol"):
                if get(getattr(bench.dut, name)):
                    bench.error(f"{name} high during reset")
    bench.dut.rst.value = 0
    bench.model.reset()
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3], p_packet=1.0, p_sel=1.0)
    bench.column = TbColumn(bench, p_command=0.4)
    bench.in_reset = False
    bench.stored_history.clear()
    bench.log.info("sending a first word in the first cycle after reset")
    await bench.run(1)
    bench.check_reads = True
    if bench.model.next_tag != 1:
        bench.error("no packet started in the first cycle after reset")
    await bench.run(2000)
    await bench.drain()
    bench.finish()


class MacroRow:
    """One row of a RAM built from 64-bit macros, read and written as one word."""

    def __init__(self, slices, address, width):
        self.slices = slices
        self.address = address
        self.width = width

    def __len__(self):
        return self.width

    @property
    def value(self):
        word = 0
        for index, memory in enumerate(self.slices):
            word |= get(memory[self.address]) << (index * MACRO_W)
        return word & ((1 << self.width) - 1)

    @value.setter
    def value(self, word):
        for index, memory in enumerate(self.slices):
            memory[self.address].value = (word >> (index * MACRO_W)) & ((1 << MACRO_W) - 1)


class MacroMemory:
    """Storage of a RAM wrapper built from macros, indexed like its array."""

    def __init__(self, wrapper, width):
        count = (width + MACRO_W - 1) // MACRO_W
        self.slices = [wrapper.g_slice[index].u_macro.mem for index in range(count)]
        self.rows = [MacroRow(self.slices, address, width) for address in range(len(self.slices[0]))]

    def __len__(self):
        return len(self.rows)

    def __getitem__(self, address):
        return self.rows[address]


def find_ram(dut, data=False):
    """Return the storage array of the data RAM or of the descriptor RAM."""
    for child in dut:
        if not isinstance(child, HierarchyObject) or isinstance(child, HierarchyArrayObject):
            continue
        try:
            width = get(child.WIDTH)
            memory = MacroMemory(child, width) if MACROS else child.mem
        except AttributeError:
            continue
        if (width == D["RAM_W"]) == data and len(memory) == D["XP_DEPTH"]:
            return memory
    return None


def find_descriptor_ram(dut):
    return find_ram(dut, data=False)


async def write_packet(bench, source, memory, declared):
    """Write one packet of the declared words and return its descriptor entry."""
    source.min_words = source.max_words = declared
    packet = source.random_packet()
    before = [get(memory[index]) for index in range(len(memory))]
    for word in packet.words:
        bench.extra_row = (packet, True, word)
        await bench.run(1, source_on=False)
    await bench.run(6, source_on=False)
    changed = [index for index in range(len(memory)) if get(memory[index]) != before[index]]
    if len(changed) != 1:
        bench.error(f"{len(changed)} descriptor entries changed by one packet")
        return None, packet
    return changed[0], packet


@cocotb.test()
async def xp_descriptor_ecc(dut):
    bench = await start_bench(dut, 909, 8000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    bench.ecc_events = []
    memory = find_descriptor_ram(dut)
    if memory is None:
        bench.error("descriptor RAM storage not reachable from the testbench")
        bench.finish()
    bench.log.info("descriptor RAM entries are %d bits wide", len(memory[0]))
    for index in range(len(memory)):
        memory[index].value = bench.rng.getrandbits(len(memory[0]))
    await bench.run(2, source_on=False)
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)

    async def send(declared):
        entry, packet = await write_packet(bench, source, memory, declared)
        if entry is None:
            return None, packet
        value = get(memory[entry])
        expected = encode_descriptor(packet.units, 0, 0)
        data_mask = (1 << D["DESC_DATA_W"]) - 1
        if value & data_mask != expected & data_mask:
            bench.error(f"descriptor entry {value:#x}, expected data {expected & data_mask:#x}")
        return entry, packet

    async def end_one():
        entry = bench.column.queues[0].popleft()
        for index in range(entry["words"]):
            bench.extra_command = (OP_READ, 0, int(index == 0), int(index == entry["words"] - 1),
                                   entry["words"])
            await bench.run(1, source_on=False)
        await bench.run(12, source_on=False)

    bench.log.info("filling the window with eight two-word packets")
    for _ in range(WIN_DEPTH):
        await send(2)
    await bench.run(10, source_on=False)
    bench.log.info("flipping one bit of the ninth descriptor, two of the tenth")
    single, _ = await send(3)
    double, _ = await send(4)
    if single is None or double is None:
        bench.finish()
    memory[single].value = get(memory[single]) ^ (1 << 3)
    memory[double].value = get(memory[double]) ^ 0b100010
    await bench.run(2, source_on=False)

    pushes = bench.model.pushes
    await end_one()
    corrected = sum(event[1] for event in bench.ecc_events)
    if bench.model.pushes != pushes + 1:
        bench.error("no push of the descriptor with one flipped bit")
    if corrected != 1:
        bench.error(f"{corrected} corrected-error events, expected 1")

    bench.model.sizes = [128, 0, 0, 0]
    await end_one()
    uncorrectable = sum(event[2] for event in bench.ecc_events)
    corrected = sum(event[1] for event in bench.ecc_events)
    if corrected != 1:
        bench.error(f"{corrected} corrected-error events after a double-bit error, expected 1")
    if uncorrectable != 1:
        bench.error(f"{uncorrectable} uncorrectable-error events, expected 1")
    if bench.model.pushes != pushes + 1:
        bench.error("push of the descriptor with two flipped bits")

    bench.log.info("serving the packets already pushed")
    while bench.column.queues[0]:
        await end_one()
    await send(1)
    await bench.run(20, source_on=False)
    if bench.model.pushes != pushes + 1:
        bench.error("push after an uncorrectable descriptor error")

    bench.log.info("core reset clears the stop")
    await bench.reset()
    bench.model.reset()
    bench.ecc_events = None
    bench.stored_history.clear()
    bench.source = RowSource(bench, [128, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.7)
    await bench.run(1000)
    await bench.drain()
    bench.finish()


# SECDED positions of the lane data bits
LANE_POSITIONS = [position for position in range(3, D["LANE_CODE_W"]) if position & (position - 1)]


def descriptor_syndrome(flips):
    """Return the Hamming syndrome of a set of flipped descriptor RAM bits."""
    data_w = D["DESC_DATA_W"]
    tag_lsb = D["DESC_W"]
    hamming_w = D["CHECK_W"] - 1
    syndrome = 0
    for bit in flips:
        if bit < data_w:
            syndrome ^= LANE_POSITIONS[bit]
        elif bit < data_w + hamming_w:
            syndrome ^= 1 << (bit - data_w)
        elif bit >= tag_lsb:
            syndrome ^= LANE_POSITIONS[data_w + bit - tag_lsb]
    return syndrome


@cocotb.test()
async def xp_descriptor_padding_syndrome(dut):
    bench = await start_bench(dut, 910, 6000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    bench.ecc_events = []
    memory = find_descriptor_ram(dut)
    if memory is None:
        bench.error("descriptor RAM storage not reachable from the testbench")
        bench.finish()
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)

    # Pick three stored bits whose syndrome names a padding bit
    # A single flip of the stored bits never names one of the zero padding
    # bits, so this pattern must count once, as uncorrectable.
    padding = set(LANE_POSITIONS[D["DESC_DATA_W"] + D["TAG_W"]:])
    width = len(memory[0])
    flips = next(
        (first, second, third)
        for first in range(width)
        for second in range(first + 1, width)
        for third in range(second + 1, width)
        if descriptor_syndrome((first, second, third)) in padding
    )
    bench.log.info("flipping descriptor bits %s, syndrome %d", flips, descriptor_syndrome(flips))

    async def send(declared):
        entry, _ = await write_packet(bench, source, memory, declared)
        return entry

    # Fill the window, then hold one descriptor back
    bench.log.info("filling the window with eight two-word packets")
    for _ in range(WIN_DEPTH):
        await send(2)
    await bench.run(10, source_on=False)
    held = await send(3)
    if held is None:
        bench.finish()
    mask = sum(1 << bit for bit in flips)
    memory[held].value = get(memory[held]) ^ mask
    await bench.run(2, source_on=False)

    # Free one window entry so the held descriptor is read
    bench.log.info("ending one packet so the damaged descriptor is read")
    pushes = bench.model.pushes
    entry = bench.column.queues[0].popleft()
    for index in range(entry["words"]):
        bench.extra_command = (OP_READ, 0, int(index == 0), int(index == entry["words"] - 1),
                               entry["words"])
        await bench.run(1, source_on=False)
    await bench.run(20, source_on=False)

    # Check one uncorrectable event and no push
    events = [(corrected, uncorrectable) for _, corrected, uncorrectable in bench.ecc_events]
    bench.log.info("descriptor ECC events %s", events)
    if events != [(0, 1)]:
        bench.error(f"ECC events {events}, expected one uncorrectable and no corrected event")
    if bench.model.pushes != pushes:
        bench.error("push of a descriptor with a padding-bit syndrome")

    bench.log.info("core reset clears the stop")
    await bench.reset()
    bench.model.reset()
    bench.ecc_events = None
    bench.stored_history.clear()
    bench.source = RowSource(bench, [128, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.7)
    await bench.run(500)
    await bench.drain()
    bench.finish()


async def send_packet(bench, source, cls, declared):
    """Drive one selected packet of a class on the row bus and return the model's record."""
    source.classes = [cls]
    source.min_words = source.max_words = declared
    packet = source.random_packet()
    for word in packet.words:
        bench.extra_row = (packet, True, word)
        await bench.run(1, source_on=False)
    return bench.model.classes[cls].packets[-1] if bench.model.classes[cls].packets else None


@cocotb.test()
async def xp_rebase_on_apply(dut):
    bench = await start_bench(dut, 1001, 20000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3])
    bench.column = TbColumn(bench, p_command=0.5)
    memory = find_ram(dut, data=True)
    if memory is None:
        bench.error("data RAM storage not reachable from the testbench")
        bench.finish()

    # Run traffic so that every pointer leaves its base
    bench.log.info("random four-class traffic in the first layout")
    await bench.run(3000)
    await bench.drain()

    # Load the new layout with the apply pulse in its first cycle
    bases = [0, 20, 50, 90]
    sizes = [20, 30, 40, 38]
    bench.log.info("applying bases %s sizes %s", bases, sizes)
    bench.model.bases = bases
    bench.model.sizes = sizes
    bench.configure()
    dut.s_apply.value = 1
    await bench.run(1, source_on=False)
    dut.s_apply.value = 0

    # Send one packet per class and find its first word at the new base
    bench.column.p_command = 0.0
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)
    for cls in range(CLASSES):
        packet = await send_packet(bench, source, cls, 2)
        await bench.run(3, source_on=False)
        if packet is None:
            bench.error(f"class {cls}: packet not taken after the apply")
            continue
        stored = get(memory[bases[cls]])
        if stored != packet.words[0]:
            bench.error(
                f"class {cls}: word at new base {bases[cls]} is {stored:#x}, "
                f"expected {packet.words[0]:#x}"
            )
        else:
            bench.log.info("class %d: first word found at base %d", cls, bases[cls])

    # Run traffic in the new layout
    bench.column.p_command = 0.5
    bench.source = RowSource(bench, sizes, [0, 1, 2, 3])
    bench.source.free = [size - 2 for size in sizes]
    bench.log.info("random four-class traffic in the new layout")
    await bench.run(3000)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_age_guard(dut):
    bench = await start_bench(dut, 1002, 20000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    bench.age_tick_level = 0.0
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3])
    bench.column = TbColumn(bench, p_command=0.0)
    model = bench.model
    clean = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)
    marked = RowSource(bench, [10**6] * 4, [0], p_mark=1.0, p_error=0, p_short=0)

    async def tick():
        bench.age_tick_level = 1.0
        await bench.run(1, source_on=False)
        bench.age_tick_level = 0.0

    # Hold packets across two, one and no ticks in every class. The oldest
    # packet of class 1 is marked, so it is discarded unread, and the one
    # behind it must not take its place as aged.
    bench.log.info("holding packets of every class across two, one and no age ticks")
    for round_number in range(3):
        for cls in range(CLASSES):
            source = marked if round_number == 0 and cls == 1 else clean
            await send_packet(bench, source, cls, 1 + (cls + round_number) % 3)
            await bench.run(2, source_on=False)
        await bench.run(10, source_on=False)
        if round_number < 2:
            await tick()
    bench.column.p_command = 1.0
    await bench.drain()
    if (model.first_reads, model.aged_reads) != (11, 3):
        bench.error(
            f"{model.first_reads} first words read with {model.aged_reads} aged, "
            f"expected 11 with 3 aged"
        )

    # Run random traffic with frequent ticks and marked packets discarded unread
    bench.log.info("random traffic with an age tick every few cycles")
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3])
    bench.age_tick_level = 0.2
    bench.column.p_command = 0.5
    await bench.run(4000)
    await bench.drain()
    bench.finish()


async def wait_for(bench, condition, limit, text):
    """Run until the condition holds, and report the cycles it took."""
    for count in range(limit):
        if condition():
            return count
        await bench.run(1, source_on=False)
    bench.error(f"{text} not seen within {limit} cycles")
    return None


async def command_packet(bench, cls, op):
    """Send the commands of the head pushed packet of a class, as the scheduler would."""
    entry = bench.column.queues[cls].popleft()
    if op == OP_DISCARD:
        bench.extra_command = (OP_DISCARD, cls, 1, 1, entry["words"])
        await bench.run(1, source_on=False)
        return
    for index in range(entry["words"]):
        last = int(index == entry["words"] - 1)
        bench.extra_command = (OP_READ, cls, int(index == 0), last, entry["words"])
        await bench.run(1, source_on=False)


async def timeout_case(dut, seed, limit, phase):
    bench = await start_bench(dut, seed, 40000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    bench.model.hol_timeout = limit
    bench.configure()
    bench.tick_period = TICK
    bench.tick_phase = bench.cycle + phase
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)
    model = bench.model

    def requested(packet):
        return lambda: packet.timeout_cycle is not None

    # Two heads time out, each class shows its own request
    bench.log.info("timeout %d ticks, tick phase %d: holding heads of classes 2 and 1", limit, phase)
    second = await send_packet(bench, source, 2, 3)
    await bench.run(TICK + 100, source_on=False)
    first = await send_packet(bench, source, 1, 2)
    await wait_for(bench, requested(second), (limit + 1) * TICK, "class 2 request")
    await wait_for(bench, requested(first), (limit + 1) * TICK, "class 1 request")
    await bench.run(8, source_on=False)
    tags = unpack(get(dut.m_tmo_tag), D["TAG_W"], CLASSES)
    if get(dut.m_tmo_valid) != 0b0110 or (tags[1], tags[2]) != (first.tag, second.tag):
        bench.error("requests of classes 1 and 2 not shown together")

    # Discard the class 1 head, then read the class 2 head
    bench.log.info("discarding the class 1 head, reading the class 2 head")
    await command_packet(bench, 1, OP_DISCARD)
    await bench.run(4, source_on=False)
    tags = unpack(get(dut.m_tmo_tag), D["TAG_W"], CLASSES)
    if get(dut.m_tmo_valid) != 0b0100 or tags[2] != second.tag:
        bench.error("class 2 request not shown alone after the class 1 head left")
    await command_packet(bench, 2, OP_READ)
    await bench.run(4, source_on=False)
    if get(dut.m_tmo_valid):
        bench.error("request held after the head was read")

    # A head that follows a timed-out head starts its age when it becomes the head
    bench.log.info("two class 0 packets: the second ages from the first one's discard")
    head = await send_packet(bench, source, 0, 1)
    behind = await send_packet(bench, source, 0, 4)
    await wait_for(bench, requested(head), (limit + 1) * TICK, "class 0 request")
    await bench.run(TICK // 2, source_on=False)
    await command_packet(bench, 0, OP_DISCARD)
    await wait_for(bench, requested(behind), (limit + 1) * TICK, "request for the second head")

    # A first command stops the age of a head for good
    bench.log.info("a read of the first word stops the age")
    entry = bench.column.queues[0][0]
    bench.extra_command = (OP_READ, 0, 1, 0, entry["words"])
    entry["next"] = 1
    await bench.run(4, source_on=False)
    if get(dut.m_tmo_valid):
        bench.error("request held after the first read command")
    await bench.run((limit + 1) * TICK, source_on=False)
    if get(dut.m_tmo_valid):
        bench.error("request for a head that is being read")
    bench.column.p_command = 1.0
    await bench.drain()
    for cycle, cls, tag, waited in model.timeouts:
        bench.log.info("request at cycle %d class %d tag %d after %d cycles", cycle, cls, tag, waited)
    if len(model.timeouts) != 4:
        bench.error(f"{len(model.timeouts)} timeout requests, expected 4")
    bench.finish()


@cocotb.test()
async def xp_timeout_one_tick(dut):
    await timeout_case(dut, 1101, 1, 5)


@cocotb.test()
async def xp_timeout_three_ticks(dut):
    await timeout_case(dut, 1102, 3, 700)


@cocotb.test()
async def xp_timeout_three_ticks_late_phase(dut):
    await timeout_case(dut, 1103, 3, 1020)


@cocotb.test()
async def xp_timeout_turned_off(dut):
    bench = await start_bench(dut, 1104, 20000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    bench.model.hol_timeout = 1
    bench.configure()
    bench.tick_period = TICK
    bench.tick_phase = bench.cycle + 3
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)

    # Let a head of class 3 time out
    bench.log.info("holding a class 3 head until its request stands")
    head = await send_packet(bench, source, 3, 2)
    await wait_for(bench, lambda: head.timeout_cycle is not None, 3 * TICK, "class 3 request")
    await bench.run(5, source_on=False)

    # Turn the timeout off with the request standing
    bench.log.info("timeout set to 0 with the request standing")
    dut.cfg_hol_timeout.value = 0
    await bench.run(1, source_on=False)
    bench.model.hol_timeout = 0
    for _ in range(2 * TICK):
        await bench.run(1, source_on=False)
        if get(dut.m_tmo_valid):
            bench.error("timeout request after the timeout was set to 0")
            break
    bench.column.p_command = 1.0
    await bench.drain()
    bench.finish()


INJECT_DATA = D["INJECT_DATA"]
INJECT_SIDE = D["INJECT_SIDE"]
INJECT_DESC = D["INJECT_DESC"]


def descriptor_entry(packet):
    """Stored descriptor entry of a complete packet, from the field layout."""
    data = packet.final_units | (packet.error << D["DESC_ERROR"]) | (packet.mark << D["DESC_MARK"])
    data |= packet.tag << D["DESC_DATA_W"]
    check = secded_check(data, D["DESC_DATA_W"] + D["TAG_W"])
    low = data & ((1 << D["DESC_DATA_W"]) - 1)
    return low | (check << D["DESC_DATA_W"]) | (packet.tag << D["DESC_W"])


def flip_mask(target, lane, double):
    if target == INJECT_SIDE:
        return 1 << (D["CODE_W"] + D["SIDE_STAMP_LSB"])
    if target == INJECT_DESC:
        return 0b11 if double else 0b1
    low = lane * D["LANE_CODE_W"]
    return (0b11 if double else 0b1) << low


def snapshot(memory):
    return [get(memory[index]) for index in range(len(memory))]


def changed_values(memory, before):
    return sorted(get(memory[index]) for index in range(len(memory))
                  if get(memory[index]) != before[index])


async def inject_case(bench, source, target, lane, double):
    """Arm one injection, write two packets and check that only the first write is corrupted."""
    dut = bench.dut
    data_memory = find_ram(dut, data=True)
    desc_memory = find_ram(dut, data=False)
    mask = flip_mask(target, lane, double)
    bench.log.info("injecting target %d lane %d double %d", target, lane, double)
    dut.s_inject_target.value = target
    dut.s_inject_lane.value = lane
    dut.s_inject_double.value = double
    dut.s_inject_arm.value = 1
    bench.inject_done = []
    await bench.run(3, source_on=False)
    if bench.inject_done:
        bench.error("done pulse with no write")

    # Write the packet that takes the corruption
    data_before = snapshot(data_memory)
    desc_before = snapshot(desc_memory)
    start = bench.cycle
    packet = await send_packet(bench, source, 0, 2)
    await bench.run(3, source_on=False)
    dut.s_inject_arm.value = 0
    if target == INJECT_DESC:
        written = start + packet.declared - 1
    else:
        written = start
    if bench.inject_done != [written + 1]:
        bench.error(f"done pulses at {bench.inject_done}, expected one at {written + 1}")

    # Compare the stored copies with the clean words and the flip
    clean = list(packet.words)
    entry = descriptor_entry(packet)
    if target == INJECT_DESC:
        expected_data = sorted(clean)
        expected_desc = [entry ^ mask]
    else:
        expected_data = sorted([clean[0] ^ mask] + clean[1:])
        expected_desc = [entry]
        packet.words[0] ^= mask
    if changed_values(data_memory, data_before) != expected_data:
        bench.error("stored data words differ from the clean words with one flipped word")
    if changed_values(desc_memory, desc_before) != expected_desc:
        bench.error(f"stored descriptor differs from {expected_desc[0]:#x}")

    # The next packet is stored clean
    bench.inject_done = []
    data_before = snapshot(data_memory)
    follower = await send_packet(bench, source, 0, 2)
    await bench.run(3, source_on=False)
    if bench.inject_done:
        bench.error("second corruption after one arm")
    if changed_values(data_memory, data_before) != sorted(follower.words):
        bench.error("packet after the corrupted one stored with a flip")


@cocotb.test()
async def xp_inject(dut):
    bench = await start_bench(dut, 1201, 20000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    bench.ecc_events = []
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)
    cases = [
        (INJECT_DATA, 0, 0),
        (INJECT_DATA, 1, 1),
        (INJECT_DATA, 2, 0),
        (INJECT_DATA, 3, 1),
        (INJECT_SIDE, 0, 0),
        (INJECT_SIDE, 2, 1),
        (INJECT_DESC, 0, 0),
    ]
    for target, lane, double in cases:
        await inject_case(bench, source, target, lane, double)
        bench.column.p_command = 1.0
        await bench.drain()
        bench.column.p_command = 0.0

    # Only the single-bit descriptor flip reaches the descriptor decoder
    events = [(corrected, uncorrectable) for _, corrected, uncorrectable in bench.ecc_events]
    if events != [(1, 0)]:
        bench.error(f"descriptor ECC events {events}, expected one corrected")
    bench.finish()


@cocotb.test()
async def xp_inject_rearm(dut):
    bench = await start_bench(dut, 1251, 20000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    bench.ecc_events = []
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)
    data_memory = find_ram(dut, data=True)
    mask = flip_mask(INJECT_DATA, 1, 0)
    dut.s_inject_target.value = INJECT_DATA
    dut.s_inject_lane.value = 1
    dut.s_inject_double.value = 0
    dut.s_inject_arm.value = 1
    generation = 0

    # Write packets with the arm held high, toggling the generation after some
    for rearm_gap, rearm in [(None, False), (1, True), (0, False), (2, True), (3, True)]:
        if rearm:
            await bench.run(rearm_gap, source_on=False)
            generation ^= 1
            dut.s_inject_generation.value = generation
            bench.log.info("new generation %d after %d idle cycles", generation, rearm_gap)
        bench.inject_done = []
        data_before = snapshot(data_memory)
        start = bench.cycle
        packet = await send_packet(bench, source, 0, 2)
        await bench.run(2, source_on=False)
        corrupted = rearm or rearm_gap is None
        expected = [start + 1] if corrupted else []
        if bench.inject_done != expected:
            bench.error(f"done pulses at {bench.inject_done}, expected {expected}")
        clean = list(packet.words)
        if corrupted:
            packet.words[0] ^= mask
            expected_words = sorted([clean[0] ^ mask] + clean[1:])
        else:
            expected_words = sorted(clean)
        if changed_values(data_memory, data_before) != expected_words:
            bench.error("stored words differ from the expected corruption")

    dut.s_inject_arm.value = 0
    bench.column.p_command = 1.0
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_inject_desc_cut_through(dut):
    bench = await start_bench(
        dut, 1261, 20000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0], ct_enable=1, threshold=1
    )
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    bench.ecc_events = []
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)
    desc_memory = find_ram(dut, data=False)
    dut.s_inject_target.value = INJECT_DESC
    dut.s_inject_double.value = 0
    dut.s_inject_arm.value = 1
    bench.inject_done = []

    # Write a packet that is pushed while open, so it has no descriptor
    bench.log.info("descriptor injection armed, a packet pushed open")
    desc_before = snapshot(desc_memory)
    incomplete = bench.incomplete_pushes
    await send_packet(bench, source, 0, 4)
    await bench.run(4, source_on=False)
    if bench.incomplete_pushes != incomplete + 1:
        bench.error("packet not pushed before it was complete")
    if bench.inject_done:
        bench.error(f"done pulse at {bench.inject_done} for a packet with no descriptor")
    if changed_values(desc_memory, desc_before):
        bench.error("descriptor written for a packet pushed open")

    # A one-word packet is stored whole and takes the flip
    bench.log.info("a one-word packet takes the armed flip")
    start = bench.cycle
    packet = await send_packet(bench, source, 0, 1)
    await bench.run(4, source_on=False)
    dut.s_inject_arm.value = 0
    if bench.inject_done != [start + 1]:
        bench.error(f"done pulses at {bench.inject_done}, expected one at {start + 1}")
    expected = [descriptor_entry(packet) ^ flip_mask(INJECT_DESC, 0, 0)]
    if changed_values(desc_memory, desc_before) != expected:
        bench.error("descriptor of the whole packet not stored with the flip")

    bench.column.p_command = 1.0
    await bench.drain()
    events = [(corrected, uncorrectable) for _, corrected, uncorrectable in bench.ecc_events]
    if events != [(1, 0)]:
        bench.error(f"descriptor ECC events {events}, expected one corrected")
    bench.finish()


@cocotb.test()
async def xp_stopped_clear(dut):
    bench = await start_bench(dut, 1301, 20000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.source = RowSource(bench, [0, 0, 0, 0], [0])
    bench.column = TbColumn(bench, p_command=0.0)
    bench.ecc_events = []
    model = bench.model
    source = RowSource(bench, [10**6] * 4, [0], p_mark=0, p_error=0, p_short=0)
    data_memory = find_ram(dut, data=True)

    # Push three packets, then stop the crosspoint with a double-bit descriptor flip
    bench.log.info("pushing three packets, then a descriptor with two flipped bits")
    for _ in range(3):
        await send_packet(bench, source, 0, 3)
    await bench.run(10, source_on=False)
    dut.s_inject_target.value = INJECT_DESC
    dut.s_inject_double.value = 1
    dut.s_inject_arm.value = 1
    await send_packet(bench, source, 0, 2)
    await bench.run(2, source_on=False)
    dut.s_inject_arm.value = 0
    await bench.run(10, source_on=False)
    await send_packet(bench, source, 0, 4)
    await bench.run(20, source_on=False)
    events = [(corrected, uncorrectable) for _, corrected, uncorrectable in bench.ecc_events]
    if events != [(0, 1)]:
        bench.error(f"descriptor ECC events {events}, expected one uncorrectable")
    if model.pushes != 3:
        bench.error(f"{model.pushes} pushes, expected 3 before the stop")

    # Without a discard drain the crosspoint keeps what it holds
    bench.log.info("serving the pushed packets outside a drain")
    await command_packet(bench, 0, OP_READ)
    await command_packet(bench, 0, OP_DISCARD)
    await bench.run(30, source_on=False)
    if get(dut.m_empty):
        bench.error("stopped crosspoint empty outside a discard drain")

    # In a discard drain it clears once the last pushed packet has left
    bench.log.info("discard drain: clearing after the last pushed packet leaves")
    dut.s_drain_discard.value = 1
    await bench.run(20, source_on=False)
    if get(dut.m_empty):
        bench.error("stopped crosspoint cleared while a pushed packet was held")
    bench.check_empty = False
    departures = model.departures
    await command_packet(bench, 0, OP_DISCARD)
    cycles = await wait_for(bench, lambda: get(dut.m_empty) == 1, 10, "m_empty after the clear")
    bench.log.info("m_empty rose %s cycles after the last discard command", cycles)
    lost = model.clear_held()
    bench.stored_history.clear()
    bench.check_empty = True
    await bench.run(20, source_on=False)
    if lost != 2:
        bench.error(f"{lost} packets lost at the clear, expected 2")
    if model.departures != departures + 1:
        bench.error(f"{model.departures - departures} departures, expected 1 for the discard")

    # The cleared crosspoint takes and pushes packets from its region base
    bench.log.info("sending after the clear")
    dut.s_drain_discard.value = 0
    data_before = snapshot(data_memory)
    packet = await send_packet(bench, source, 0, 2)
    await bench.run(10, source_on=False)
    if get(data_memory[0]) != packet.words[0] or data_before[0] == packet.words[0]:
        bench.error("first word after the clear not stored at the region base")
    if model.pushes != 4:
        bench.error("no push after the clear")
    bench.source = RowSource(bench, [126, 0, 0, 0], [0])
    bench.column.p_command = 0.7
    await bench.run(2000)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_timeout_random(dut):
    bench = await start_bench(
        dut, 1401, 60000, MODE_FOUR, FOUR_BASES, FOUR_SIZES, ct_enable=1, threshold=3
    )
    bench.model.hol_timeout = 2
    bench.configure()
    bench.tick_period = TICK
    bench.tick_phase = bench.cycle + 300
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3], p_short=0.1, p_gap=0.3)
    bench.column = TbColumn(bench, p_command=0.2)
    bench.column.honour_timeouts = True
    bench.log.info("column serving two classes at a time, timeout 2 ticks")
    for _ in range(10):
        bench.column.served = sorted(bench.rng.sample(range(CLASSES), 2))
        bench.log.info("serving classes %s", bench.column.served)
        await bench.run(4000)
    bench.column.served = range(CLASSES)
    bench.column.p_command = 1.0
    await bench.drain()
    bench.log.info(
        "pushes %d, timeout requests %d, timeout discards %d",
        bench.model.pushes,
        len(bench.model.timeouts),
        bench.column.timeout_discards,
    )
    if bench.column.timeout_discards < 5:
        bench.error(f"only {bench.column.timeout_discards} timeout discards")
    bench.finish()


# Gang slices


def beats_of(words):
    return (words + 3) // 4


class GangPacket:
    """A packet of an input gang or of a port sending to an output gang, as one row sees it."""

    def __init__(self, cls, packet_words, units, mark, stamp, error):
        self.cls = cls
        self.packet_words = packet_words
        self.beats = beats_of(packet_words)
        # The adapter charges every crosspoint of the set with the slice
        self.declared = self.beats
        self.units = units
        self.mark = mark
        self.stamp = stamp
        self.stamped = 0
        self.error = error
        self.words = []


class SliceSource(RowSource):
    """Ingress stand-in for one lane row of an input gang, or for a port row sending to a gang.

    A lane row carries its lane's word of every beat, pads included. A port row carries every
    word of the packet, and the column lane takes word k when k mod 4 is its lane, or the pad
    written with the last word when its lane has no word in the last beat.
    """

    def __init__(self, bench, sizes, classes, row_gang, lane, **options):
        super().__init__(bench, sizes, classes, **options)
        self.row_gang = row_gang
        self.lane = lane

    def random_packet(self):
        rng = self.rng
        words = rng.randint(self.min_words, self.max_words)
        if words == 1:
            length = D["MIN_BYTES"]
        else:
            length = rng.randrange(32 * (words - 1) + 4, 32 * words + 1, 4)
        packet = GangPacket(
            rng.choice(self.classes),
            words,
            length // 4,
            int(rng.random() < self.p_mark),
            rng.getrandbits(D["TIME_W"]),
            int(rng.random() < self.p_error),
        )
        packet.stamped = rng.getrandbits(1)
        codes = [encode_word(rng.getrandbits(D["WORD_W"])) for _ in range(words)]
        beats = packet.beats
        if self.row_gang:
            for beat in range(beats):
                index = 4 * beat + self.lane
                code = codes[index] if index < words else ZERO_CODE
                last = beat == beats - 1
                error = packet.error if last else rng.getrandbits(1)
                packet.words.append(
                    (
                        1,
                        int(beat == 0),
                        int(last),
                        rng.getrandbits(1),
                        rng.getrandbits(1),
                        code,
                        error,
                    )
                )
        else:
            for index in range(words):
                last = index == words - 1
                here = index % 4 == self.lane or (last and self.lane > (words - 1) % 4)
                error = packet.error if last else rng.getrandbits(1)
                packet.words.append(
                    (
                        int(here),
                        int(index < 4),
                        int(index >= 4 * (beats - 1)),
                        int(index == 0),
                        int(last),
                        codes[index],
                        error,
                    )
                )
        return packet

    def next_word(self):
        self.refill()
        if not self.queue:
            return None
        packet, selected, word = self.queue[0]
        if word is not packet.words[0] and self.rng.random() < self.p_gap:
            return None
        self.queue.popleft()
        return packet, selected, word


class SliceColumn(TbColumn):
    """Scheduler stand-in for a gang set.

    A gang column reads a slice beat by beat, every lane in the same command. A port column
    reads an input gang's packet word by word, word k from lane k mod 4, so this crosspoint is
    named only by its own lane's words, and the command of the last word frees every lane.
    A member learns of a packet when its own slice opens. It is read as its leader would show
    it written, whole first when the packet is marked, errored or comes from a port.
    """

    def __init__(self, bench, lane, col_gang, p_command=0.7):
        super().__init__(bench, p_command)
        self.lane = lane
        self.col_gang = col_gang
        self.leader = bench.model.leader
        self.open_reads = 0

    def opened(self, packet):
        if self.leader:
            return
        words = packet.declared if self.col_gang else packet.packet_words
        self.queues[packet.cls].append(
            {
                "packet": packet,
                "tag": packet.tag,
                "words": words,
                "mark": 0,
                "final": words,
                "seen": 0,
                "next": 0,
                "member": True,
            }
        )

    def ready(self, entry):
        if not entry.get("member"):
            return super().ready(entry)
        packet = entry["packet"]
        model = self.bench.model
        settled = packet.complete and packet.complete_cycle <= self.bench.cycle - 2
        if packet.mark or (packet.error and entry["next"] == 0) or model.port_to_gang:
            entry["mark"] = int(settled and (packet.mark or packet.error) and entry["next"] == 0)
            if not settled:
                return False
        entry["seen"] = model.shown_words(packet, packet.written_by(self.bench.cycle - 2))
        return super().ready(entry)

    def discard(self, cls, words):
        # A port column names the leader row only, a gang column every lane
        valid = int(self.col_gang or self.lane == 0)
        return (OP_DISCARD, cls, 1, 1, words, valid, 1)

    def next_command(self):
        command = self.timeout_command()
        if command is not None:
            return self.discard(command[1], command[4])
        if self.rng.random() >= self.p_command:
            return None
        choices = [
            cls for cls in self.served if self.queues[cls] and self.ready(self.queues[cls][0])
        ]
        if not choices:
            return None
        cls = self.rng.choice(choices)
        entry = self.queues[cls][0]
        if entry["mark"]:
            self.queues[cls].popleft()
            return self.discard(cls, entry["words"])
        index = entry["next"]
        entry["next"] += 1
        last = entry["final"] is not None and entry["next"] == entry["final"]
        if last:
            self.queues[cls].popleft()
        valid = 1 if self.col_gang else int(index % 4 == self.lane)
        if valid and not entry["packet"].complete:
            self.open_reads += 1
        return (OP_READ, cls, int(index == 0), int(last), entry["words"], valid, int(last))


async def start_gang_bench(dut, seed, max_cycles, gang, mode, bases, sizes, **options):
    bench = XpointBench(dut, seed, max_cycles, mode, bases, sizes, **options)
    bench.gang = gang
    bench.configure()
    await bench.start()
    await bench.reset()
    return bench


def set_gang_role(bench, gang, sizes, classes, **options):
    """Give an empty crosspoint a new place in a set, with a fresh source and column."""
    row_gang, row_lane, col_gang, col_lane = gang
    bench.gang = gang
    bench.configure()
    # The export pipeline shows the old role for two more cycles
    bench.export_hold = bench.cycle + 3
    lane = row_lane if row_gang else col_lane
    bench.source = SliceSource(bench, sizes, classes, row_gang, lane, **options)
    bench.column = SliceColumn(bench, row_lane, col_gang, p_command=0.6)
    bench.log.info(
        "row gang %d lane %d, column gang %d lane %d: %s",
        row_gang, row_lane, col_gang, col_lane, "leader" if bench.model.leader else "member",
    )


@cocotb.test()
async def xp_gang_input_port_column(dut):
    bench = await start_gang_bench(
        dut, 1501, 60000, (1, 0, 0, 0), MODE_FOUR, FOUR_BASES, FOUR_SIZES
    )
    model = bench.model
    for lane in range(4):
        # A port column reads four words per beat written, so the source runs slower
        set_gang_role(bench, (1, lane, 0, 0), FOUR_SIZES, [0, 1, 2, 3], p_gap=0.5, p_packet=0.2)
        bench.column.p_command = 0.9
        pushes, departures = model.pushes, model.departures
        await bench.run(5000)
        await bench.drain()
        bench.log.info(
            "lane %d: pushes %d departures %d reads of open slices %d", lane,
            model.pushes - pushes, model.departures - departures, bench.column.open_reads,
        )
        if lane and not bench.column.open_reads:
            bench.error(f"member lane {lane} never read while its slice was open")
        if model.departures - departures < 200:
            bench.error(f"lane {lane}: only {model.departures - departures} slices freed")
        if lane and model.pushes != pushes:
            bench.error(f"member lane {lane} pushed")
    bench.finish()


@cocotb.test()
async def xp_gang_input_cut_through(dut):
    bench = await start_gang_bench(
        dut, 1502, 40000, (1, 0, 0, 0), MODE_FOUR, FOUR_BASES, FOUR_SIZES, ct_enable=1, threshold=5
    )
    bench.source = SliceSource(
        bench, FOUR_SIZES, [0, 1, 2, 3], 1, 0, p_gap=0.6, min_words=9, p_sel=0.95
    )
    bench.column = SliceColumn(bench, 0, 0, p_command=0.9)
    bench.log.info("input gang leader in a port column, threshold 5 packet words")
    await bench.run(12000)
    await bench.drain()
    bench.log.info("pushes %d, of them incomplete %d", bench.model.pushes, bench.incomplete_pushes)
    if bench.incomplete_pushes < 50:
        bench.error(f"only {bench.incomplete_pushes} cut-through pushes")
    bench.finish()


@cocotb.test()
async def xp_gang_column_slices(dut):
    bench = await start_gang_bench(
        dut, 1503, 60000, (1, 0, 1, 0), MODE_FOUR, FOUR_BASES, FOUR_SIZES, ct_enable=1, threshold=2
    )
    model = bench.model
    for gang in [(1, 0, 1, 0), (1, 2, 1, 2), (1, 3, 1, 3), (1, 1, 1, 0)]:
        set_gang_role(bench, gang, FOUR_SIZES, [0, 1, 2, 3], p_gap=0.4)
        pushes, departures = model.pushes, bench.incomplete_pushes
        await bench.run(5000)
        await bench.drain()
        bench.log.info(
            "pushes %d, of them incomplete %d, reads of open slices %d", model.pushes - pushes,
            bench.incomplete_pushes - departures, bench.column.open_reads,
        )
        if not bench.column.open_reads:
            bench.error("no slice read while it was open")
    if bench.incomplete_pushes < 20:
        bench.error(f"only {bench.incomplete_pushes} cut-through pushes in beats")
    bench.finish()


@cocotb.test()
async def xp_port_to_gang(dut):
    bench = await start_gang_bench(
        dut, 1504, 60000, (0, 0, 1, 0), MODE_FOUR, FOUR_BASES, FOUR_SIZES, ct_enable=1, threshold=1
    )
    model = bench.model
    for lane in range(4):
        set_gang_role(bench, (0, 0, 1, lane), FOUR_SIZES, [0, 1, 2, 3], p_gap=0.3, p_sel=0.8)
        departures = model.departures
        await bench.run(5000)
        await bench.drain()
        bench.log.info("column lane %d: %d slices freed", lane, model.departures - departures)
    if bench.incomplete_pushes:
        bench.error(f"{bench.incomplete_pushes} pushes of a port packet before it was complete")
    bench.finish()


async def send_slice(bench, source, cls, words):
    """Drive one selected gang packet on the row bus and return the model's record."""
    source.classes = [cls]
    source.min_words = source.max_words = words
    packet = source.random_packet()
    for word in packet.words:
        bench.extra_row = (packet, True, word)
        await bench.run(1, source_on=False)
    return bench.model.classes[cls].packets[-1] if bench.model.classes[cls].packets else None


@cocotb.test()
async def xp_gang_refusal(dut):
    bench = await start_gang_bench(dut, 1505, 20000, (1, 0, 0, 0), MODE_ONE, [0] * 4, [8, 0, 0, 0])
    model = bench.model
    for gang in [(1, 0, 0, 0), (1, 2, 0, 0), (0, 0, 1, 0), (0, 0, 1, 3)]:
        set_gang_role(bench, gang, [0] * 4, [0])
        bench.column.p_command = 0.0
        source = SliceSource(bench, [10**6] * 4, [0], gang[0], gang[1] or gang[3], p_mark=0,
                             p_error=0)
        violations, refusals = model.violations, model.refusals

        # Fill six of eight slice words, then send three beats into two
        bench.log.info("filling 6 of 8 words with two 3-beat slices")
        for _ in range(2):
            await send_slice(bench, source, 0, 10)
            await bench.run(4, source_on=False)
        bench.log.info("sending a 3-beat slice into 2 free words, then a 2-beat slice")
        await send_slice(bench, source, 0, 9)
        await bench.run(8, source_on=False)
        await send_slice(bench, source, 0, 8)
        await bench.run(12, source_on=False)
        if model.refusals - refusals != 1:
            bench.error(f"{model.refusals - refusals} refusals, expected 1")
        expected = 1 if model.leader else 0
        if model.violations - violations != expected:
            bench.error(f"{model.violations - violations} violation pulses, expected {expected}")
        bench.column.p_command = 1.0
        await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_gang_timeout(dut):
    bench = await start_gang_bench(
        dut, 1506, 40000, (1, 0, 0, 0), MODE_FOUR, FOUR_BASES, FOUR_SIZES
    )
    model = bench.model
    model.hol_timeout = 2
    bench.tick_period = TICK
    bench.tick_phase = bench.cycle + 100
    for gang in [(1, 0, 0, 0), (0, 0, 1, 0), (1, 0, 1, 0), (1, 1, 0, 0)]:
        set_gang_role(bench, gang, [0] * 4, [0])
        bench.column.p_command = 0.0
        bench.column.honour_timeouts = True
        source = SliceSource(bench, [10**6] * 4, [0], gang[0], gang[1] or gang[3], p_mark=0,
                             p_error=0)
        timeouts = len(model.timeouts)
        discards = bench.column.timeout_discards
        bench.log.info("holding a class 2 head and a class 1 head behind nothing")
        await send_slice(bench, source, 2, 7)
        await send_slice(bench, source, 1, 3)
        await send_slice(bench, source, 2, 10)
        await bench.run(4 * TICK, source_on=False)
        if model.leader:
            if len(model.timeouts) - timeouts < 3:
                bench.error(f"{len(model.timeouts) - timeouts} timeout requests, expected 3")
            if bench.column.timeout_discards - discards < 3:
                bench.error("heads not discarded on their timeout requests")
        bench.column.p_command = 1.0
        await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_gang_stopped_clear(dut):
    bench = await start_gang_bench(
        dut, 1507, 20000, (1, 0, 0, 0), MODE_ONE, [0] * 4, [128, 0, 0, 0]
    )
    model = bench.model
    set_gang_role(bench, (1, 0, 0, 0), [0] * 4, [0])
    bench.column.p_command = 0.0
    bench.ecc_events = []
    source = SliceSource(bench, [10**6] * 4, [0], 1, 0, p_mark=0, p_error=0)

    # Push three slices, then stop the leader with a double-bit descriptor flip
    bench.log.info("leader: three pushed slices, then a descriptor with two flipped bits")
    for _ in range(3):
        await send_slice(bench, source, 0, 6)
    await bench.run(10, source_on=False)
    dut.s_inject_target.value = INJECT_DESC
    dut.s_inject_double.value = 1
    dut.s_inject_arm.value = 1
    await send_slice(bench, source, 0, 5)
    await bench.run(2, source_on=False)
    dut.s_inject_arm.value = 0
    await bench.run(10, source_on=False)
    await send_slice(bench, source, 0, 9)
    await bench.run(20, source_on=False)
    events = [(corrected, uncorrectable) for _, corrected, uncorrectable in bench.ecc_events]
    if events != [(0, 1)]:
        bench.error(f"descriptor ECC events {events}, expected one uncorrectable")
    if model.pushes != 3:
        bench.error(f"{model.pushes} pushes, expected 3 before the stop")

    # Serve the pushed slices, then hold the rest outside a drain
    bench.column.p_command = 1.0
    await wait_for(bench, bench.column.idle, 200, "pushed slices served")
    bench.column.p_command = 0.0
    await bench.run(20, source_on=False)
    if get(dut.m_empty) or get(dut.m_set_clear):
        bench.error("stopped leader cleared outside a discard drain")

    # In a discard drain the leader announces its clear and clears one cycle later
    bench.log.info("discard drain: one set clear pulse, then empty")
    bench.check_empty = False
    dut.s_drain_discard.value = 1
    pulses = []
    for _ in range(12):
        await bench.run(1, source_on=False)
        if get(dut.m_set_clear):
            pulses.append(bench.cycle)
    if len(pulses) != 1:
        bench.error(f"set clear pulses at {pulses}, expected one")
    if not get(dut.m_empty):
        bench.error("stopped leader not empty after its set clear")
    lost = model.clear_held()
    if lost != 2:
        bench.error(f"{lost} slices lost at the clear, expected 2")
    dut.s_drain_discard.value = 0
    bench.stored_history.clear()
    bench.check_empty = True
    bench.ecc_events = None

    # A member holds its slices until its leader's clear comes in a discard drain
    await bench.reset()
    model.reset()
    bench.stored_history.clear()
    set_gang_role(bench, (1, 2, 0, 0), [0] * 4, [0])
    bench.column.p_command = 0.0
    source = SliceSource(bench, [10**6] * 4, [0], 1, 2, p_mark=0, p_error=0)
    bench.log.info("member: three slices held, a set clear outside a drain")
    for _ in range(3):
        await send_slice(bench, source, 0, 7)
    await bench.run(10, source_on=False)
    dut.s_set_clear.value = 1
    await bench.run(1, source_on=False)
    dut.s_set_clear.value = 0
    await bench.run(10, source_on=False)
    if get(dut.m_empty):
        bench.error("member cleared by a set clear outside a discard drain")

    bench.log.info("member: set clear in a discard drain")
    dut.s_drain_discard.value = 1
    await bench.run(3, source_on=False)
    if get(dut.m_empty) or get(dut.m_set_clear):
        bench.error("member cleared or announced a clear on its own")
    bench.check_empty = False
    dut.s_set_clear.value = 1
    await bench.run(1, source_on=False)
    dut.s_set_clear.value = 0
    await bench.run(3, source_on=False)
    if not get(dut.m_empty):
        bench.error("member not empty after its leader's clear")
    lost = model.clear_held()
    if lost != 3:
        bench.error(f"{lost} slices lost at the clear, expected 3")
    bench.column.queues = [deque() for _ in range(CLASSES)]
    dut.s_drain_discard.value = 0
    bench.stored_history.clear()
    bench.check_empty = True

    # The cleared member takes slices again from its region base
    bench.log.info("member: traffic after the clear")
    bench.source = SliceSource(bench, [120, 0, 0, 0], [0], 1, 2)
    bench.column.p_command = 0.7
    await bench.run(1500)
    await bench.drain()
    bench.finish()


# Congestion marking

MODE_TWO = D["MODE_TWO"]
MARK_LIMIT = 1 << D["MARK_THR_W"]
EVEN_BASES = [0, 32, 64, 96]
EVEN_SIZES = [32, 32, 32, 32]


def set_marking(bench, enable, thresholds):
    """Give an idle crosspoint and its model new marking settings."""
    bench.model.mark_enable = int(enable)
    bench.model.mark_thresholds = list(thresholds)
    bench.dut.cfg_mark_enable.value = int(enable)
    bench.dut.cfg_mark_threshold.value = pack(thresholds, D["MARK_THR_W"])
    bench.log.info("marking %s, thresholds %s", "on" if enable else "off", list(thresholds))


def mark_tally(model, start):
    """First words decided since an index of the model's log, and how many were marked."""
    decisions = model.marks[start:]
    return len(decisions), sum(1 for decision in decisions if decision[5])


def check_tally(bench, start, label, marked_all=False, marked_none=False, mixed=False):
    """Check the share of marked first words a phase must give, whatever the design does."""
    decided, marked = mark_tally(bench.model, start)
    bench.log.info("%s: %d first words decided, %d marked", label, decided, marked)
    if marked_all and marked != decided:
        bench.error(f"{label}: model marked {marked} of {decided}, expected all")
    if marked_none and marked:
        bench.error(f"{label}: model marked {marked} of {decided}, expected none")
    if mixed and (marked < 5 or decided - marked < 5):
        bench.error(f"stimulus: {label} gave {marked} marked and {decided - marked} unmarked")


async def mark_phase(bench, sizes, classes, thresholds, cycles, label, enable=1, **options):
    """Random traffic under one marking setting, a slow column first and then a fast one."""
    set_marking(bench, enable, thresholds)
    bench.source = RowSource(bench, sizes, classes, **options)
    await bench.run(4, source_on=False)
    start = len(bench.model.marks)
    for p_command in (0.3, 0.9):
        bench.column.p_command = p_command
        await bench.run(cycles // 2)
    await bench.drain()
    return start


@cocotb.test()
async def xp_mark_one_class(dut):
    bench = await start_bench(dut, 1601, 60000, MODE_ONE, [0, 0, 0, 0], [128, 0, 0, 0])
    bench.column = TbColumn(bench)
    sizes = bench.model.sizes
    for threshold in (0, 3, 8, 12, 16, 17, 31):
        start = await mark_phase(bench, sizes, [0], [threshold, 0, 0, 0], 3000,
                                 f"threshold {threshold}")
        check_tally(bench, start, f"one class, threshold {threshold}", marked_all=threshold == 0,
                    marked_none=threshold > 16, mixed=0 < threshold < 16)
    start = await mark_phase(bench, sizes, [0], [0, 0, 0, 0], 2000, "off", enable=0)
    check_tally(bench, start, "one class, marking off with threshold 0", marked_none=True)
    bench.finish()


@cocotb.test()
async def xp_mark_two_class(dut):
    bases, sizes = [0, 72, 0, 0], [72, 56, 0, 0]
    bench = await start_bench(dut, 1602, 60000, MODE_TWO, bases, sizes)
    bench.column = TbColumn(bench)
    for thresholds in ((0, 17), (5, 9), (11, 3), (16, 13)):
        start = await mark_phase(bench, sizes, [0, 1], list(thresholds) + [0, 0], 4000,
                                 f"thresholds {thresholds}")
        check_tally(bench, start, f"two classes, thresholds {thresholds}", mixed=True)

    # Repartition the empty row and mark against the new region sizes
    bases, sizes = [0, 40, 0, 0], [40, 88, 0, 0]
    bench.log.info("applying bases %s sizes %s", bases, sizes)
    bench.model.bases = bases
    bench.model.sizes = sizes
    bench.configure()
    dut.s_apply.value = 1
    await bench.run(1, source_on=False)
    dut.s_apply.value = 0
    start = await mark_phase(bench, sizes, [0, 1], [7, 11, 0, 0], 4000, "after the apply")
    check_tally(bench, start, "two classes after the apply", mixed=True)
    bench.finish()


@cocotb.test()
async def xp_mark_four_class(dut):
    bench = await start_bench(
        dut, 1603, 80000, MODE_FOUR, FOUR_BASES, FOUR_SIZES, ct_enable=1, threshold=2
    )
    bench.column = TbColumn(bench)
    rng = bench.rng
    for phase in range(5):
        thresholds = [rng.randrange(MARK_LIMIT) if phase else 0 for _ in range(CLASSES)]
        if phase == 1:
            thresholds = [4, 8, 12, 16]
        start = await mark_phase(bench, FOUR_SIZES, [0, 1, 2, 3], thresholds, 4000,
                                 f"phase {phase}", p_gap=0.3, p_short=0.08)
        check_tally(bench, start, f"four classes, thresholds {thresholds}",
                    marked_all=phase == 0, mixed=phase == 1)
    bench.log.info("cut-through pushes %d", bench.incomplete_pushes)
    if bench.incomplete_pushes < 50:
        bench.error(f"stimulus: only {bench.incomplete_pushes} cut-through pushes")
    bench.finish()


def plain_packet(bench, cls, declared, mark=0):
    """A whole packet of one class with no error or filler, discard marked on request."""
    source = RowSource(bench, [10**6] * 4, [cls], p_mark=float(mark), p_error=0, p_short=0)
    source.min_words = source.max_words = declared
    return source.random_packet()


async def send_words(bench, packet, words):
    """Drive some words of a packet on the row bus, one per cycle."""
    for word in words:
        bench.extra_row = (packet, True, word)
        await bench.run(1, source_on=False)


async def wait_pushed(bench, cls, count):
    """Wait until the column holds a number of pushed packets of a class."""
    await wait_for(bench, lambda: len(bench.column.queues[cls]) >= count, 40,
                   f"{count} pushes of class {cls}")


def check_decision(bench, index, label, held, marked):
    """Compare the model's decision at a log index with the value worked out by hand."""
    decisions = bench.model.marks
    if index >= len(decisions):
        bench.error(f"{label}: no first word was decided")
        return
    seen = decisions[index]
    bench.log.info("%s: H=%d Z=%d threshold %d, %s", label, seen[2], seen[3], seen[4],
                   "marked" if seen[5] else "not marked")
    if (seen[2], seen[5]) != (held, marked):
        bench.error(f"{label}: model decided H={seen[2]} marked={seen[5]}, worked out "
                    f"H={held} marked={marked}")


# Class, threshold, packet sizes held when the head's first word is read, and the outcome.
# Regions are 32, 24, 40 and 32 words.
BOUNDARY_CASES = (
    (0, 8, (10, 6), True),
    (0, 8, (10, 5), False),
    (1, 5, (8,), True),
    (1, 5, (7,), False),
    (2, 6, (10, 5), True),
    (2, 6, (10, 4), False),
    (3, 16, (10, 10, 10, 2), True),
    (3, 16, (10, 10, 10, 1), False),
    (3, 17, (10, 10, 10, 2), False),
    (3, 31, (10, 10, 10, 2), False),
    (2, 0, (1,), True),
    (1, 1, (1,), False),
    (1, 1, (2,), True),
)


@cocotb.test()
async def xp_mark_boundary(dut):
    bases, sizes = [0, 32, 56, 96], [32, 24, 40, 32]
    bench = await start_bench(dut, 1604, 30000, MODE_FOUR, bases, sizes)
    bench.source = RowSource(bench, [0] * 4, [0])
    bench.column = TbColumn(bench, p_command=0.0)
    for cls, threshold, packets, marked in BOUNDARY_CASES:
        thresholds = [0] * CLASSES
        thresholds[cls] = threshold
        set_marking(bench, 1, thresholds)
        for declared in packets:
            packet = plain_packet(bench, cls, declared)
            await send_words(bench, packet, packet.words)
        await wait_pushed(bench, cls, len(packets))
        index = len(bench.model.marks)
        await command_packet(bench, cls, OP_READ)
        check_decision(bench, index, f"class {cls} threshold {threshold} holding {packets}",
                       sum(packets), marked)
        bench.column.p_command = 1.0
        await bench.drain()
        bench.column.p_command = 0.0

    # Marking off decides nothing as marked, even at threshold 0 in a full region
    set_marking(bench, 0, [0] * CLASSES)
    for declared in (10, 10, 10, 2):
        packet = plain_packet(bench, 3, declared)
        await send_words(bench, packet, packet.words)
    await wait_pushed(bench, 3, 4)
    index = len(bench.model.marks)
    await command_packet(bench, 3, OP_READ)
    check_decision(bench, index, "marking off, full region", 32, False)
    bench.column.p_command = 1.0
    await bench.drain()
    bench.finish()


@cocotb.test()
async def xp_mark_open_packet(dut):
    bench = await start_bench(
        dut, 1605, 30000, MODE_FOUR, EVEN_BASES, EVEN_SIZES, ct_enable=1, threshold=1
    )
    bench.source = RowSource(bench, [0] * 4, [0])
    bench.column = TbColumn(bench, p_command=0.0)
    # Class 2 is marked from 4 words held in its 32
    set_marking(bench, 1, [0, 0, 2, 0])
    cls = 2

    async def read_first(extra_word=None):
        entry = bench.column.queues[cls][0]
        entry["next"] = 1
        index = len(bench.model.marks)
        bench.extra_command = (OP_READ, cls, 1, 0, entry["words"])
        bench.extra_row = extra_word
        await bench.run(1, source_on=False)
        return index

    async def finish(packet, words):
        bench.column.p_command = 1.0
        await send_words(bench, packet, words)
        await bench.drain()
        bench.column.p_command = 0.0

    # Read the first word of an open packet with 3 and with 4 words written
    for written, marked in ((3, False), (4, True)):
        packet = plain_packet(bench, cls, 10)
        await send_words(bench, packet, packet.words[:written])
        await wait_pushed(bench, cls, 1)
        await bench.run(3, source_on=False)
        index = await read_first()
        check_decision(bench, index, f"open packet, {written} of 10 words written", written,
                       marked)
        await finish(packet, packet.words[written:])

    # Write the fourth word in the cycle of the read, then one cycle before it
    for before, marked in ((0, False), (1, True)):
        packet = plain_packet(bench, cls, 10)
        await send_words(bench, packet, packet.words[:3])
        await wait_pushed(bench, cls, 1)
        await bench.run(3, source_on=False)
        if before:
            await send_words(bench, packet, packet.words[3:4])
            index = await read_first()
        else:
            index = await read_first((packet, True, packet.words[3]))
        label = "fourth word written " + ("a cycle before the read" if before else
                                          "in the cycle of the read")
        check_decision(bench, index, label, 4 if before else 3, marked)
        await finish(packet, packet.words[4:])

    # A later packet's first word counts only from the cycle after its write
    for before, marked in ((0, False), (1, True)):
        head = plain_packet(bench, cls, 3)
        await send_words(bench, head, head.words)
        await wait_pushed(bench, cls, 1)
        await bench.run(3, source_on=False)
        later = plain_packet(bench, cls, 1)
        if before:
            await send_words(bench, later, later.words)
            index = await read_first()
        else:
            index = await read_first((later, True, later.words[0]))
        label = "next packet's word written " + ("a cycle before the read" if before else
                                                 "in the cycle of the read")
        check_decision(bench, index, label, 4 if before else 3, marked)
        await finish(head, [])

    # A word of another class in the cycle of the read changes nothing
    packet = plain_packet(bench, cls, 4)
    await send_words(bench, packet, packet.words)
    await wait_pushed(bench, cls, 1)
    await bench.run(3, source_on=False)
    other = plain_packet(bench, 1, 1)
    index = await read_first((other, True, other.words[0]))
    check_decision(bench, index, "class 1 word written in the cycle of the read", 4, True)
    await finish(packet, [])
    bench.finish()


@cocotb.test()
async def xp_mark_discard_ahead(dut):
    bench = await start_bench(dut, 1606, 30000, MODE_FOUR, EVEN_BASES, EVEN_SIZES)
    bench.source = RowSource(bench, [0] * 4, [0])
    bench.column = TbColumn(bench, p_command=0.0)
    cls = 1
    set_marking(bench, 1, [0, 8, 0, 0])

    async def settle():
        bench.column.p_command = 1.0
        await bench.drain()
        bench.column.p_command = 0.0

    # A discard in the cycle before the read frees the whole packet
    for behind, marked in (((8,), False), ((8, 8), True)):
        ahead = plain_packet(bench, cls, 10, mark=1)
        await send_words(bench, ahead, ahead.words)
        for declared in behind:
            packet = plain_packet(bench, cls, declared)
            await send_words(bench, packet, packet.words)
        await wait_pushed(bench, cls, 1 + len(behind))
        await command_packet(bench, cls, OP_DISCARD)
        index = len(bench.model.marks)
        await command_packet(bench, cls, OP_READ)
        check_decision(bench, index, f"read right after a 10-word discard, {behind} behind",
                       sum(behind), marked)
        await settle()

    # A packet read whole ahead is freed word by word
    ahead = plain_packet(bench, cls, 10)
    behind = plain_packet(bench, cls, 8)
    await send_words(bench, ahead, ahead.words)
    await send_words(bench, behind, behind.words)
    await wait_pushed(bench, cls, 2)
    await command_packet(bench, cls, OP_READ)
    index = len(bench.model.marks)
    await command_packet(bench, cls, OP_READ)
    check_decision(bench, index, "read right after a 10-word packet was read", 8, False)
    await settle()

    # A refused packet is never counted
    set_marking(bench, 1, [0, 16, 0, 0])
    for declared in (10, 10, 10):
        packet = plain_packet(bench, cls, declared)
        await send_words(bench, packet, packet.words)
    refused = plain_packet(bench, cls, 4)
    violations = bench.model.violations
    await send_words(bench, refused, refused.words)
    await wait_pushed(bench, cls, 3)
    await bench.run(10, source_on=False)
    if bench.model.violations != violations + 1:
        bench.error("stimulus: the 4-word packet was not refused")
    index = len(bench.model.marks)
    await command_packet(bench, cls, OP_READ)
    check_decision(bench, index, "30 words held after a refused 4-word packet", 30, False)
    await settle()

    # The same region filled exactly is marked at threshold 16
    for declared in (10, 10, 10, 2):
        packet = plain_packet(bench, cls, declared)
        await send_words(bench, packet, packet.words)
    await wait_pushed(bench, cls, 4)
    index = len(bench.model.marks)
    await command_packet(bench, cls, OP_READ)
    check_decision(bench, index, "full region at threshold 16", 32, True)
    await settle()
    bench.finish()


@cocotb.test()
async def xp_mark_reset(dut):
    bench = await start_bench(dut, 1607, 30000, MODE_FOUR, FOUR_BASES, FOUR_SIZES)
    set_marking(bench, 1, [6, 6, 6, 6])
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3])
    bench.column = TbColumn(bench, p_command=0.3)
    bench.log.info("marking under random traffic, then a reset in mid-traffic")
    await bench.run(1500)
    bench.in_reset = True
    bench.check_reads = False
    await bench.reset(5)
    bench.model.reset()
    bench.stored_history.clear()
    bench.source = RowSource(bench, FOUR_SIZES, [0, 1, 2, 3])
    bench.column = TbColumn(bench, p_command=0.3)
    await bench.run(2)
    bench.check_reads = True
    start = len(bench.model.marks)
    await bench.run(2500)
    await bench.drain()
    check_tally(bench, start, "after the reset", mixed=True)
    bench.finish()


@cocotb.test()
async def xp_mark_gang(dut):
    bench = await start_gang_bench(
        dut, 1608, 80000, (1, 0, 1, 0), MODE_FOUR, FOUR_BASES, FOUR_SIZES, ct_enable=1, threshold=2
    )
    model = bench.model
    # Class 0 marks every first word, the others from a share of their slice words
    set_marking(bench, 1, [0, 4, 8, 12])
    roles = [(1, 0, 1, 0), (1, 2, 1, 2), (1, 1, 1, 0), (1, 0, 0, 0), (1, 3, 0, 0), (0, 0, 1, 0),
             (0, 0, 1, 2)]
    for gang in roles:
        slow = gang[0] and not gang[2]
        options = {"p_gap": 0.5, "p_packet": 0.2} if slow else {"p_gap": 0.3}
        set_gang_role(bench, gang, FOUR_SIZES, [0, 1, 2, 3], **options)
        start = len(model.marks)
        reads = model.first_reads
        for p_command in (0.3, 0.9):
            bench.column.p_command = p_command
            await bench.run(3000)
        await bench.drain()
        decided, marked = mark_tally(model, start)
        bench.log.info("gang %s: %d first words read, %d decided, %d marked", gang,
                       model.first_reads - reads, decided, marked)
        if model.leader and (marked < 5 or decided - marked < 5):
            bench.error(f"stimulus: leader {gang} decided {marked} marked, "
                        f"{decided - marked} not")
        if not model.leader and decided:
            bench.error(f"model decided {decided} first words of member {gang}")

    # Slice words count in H, so three 3-beat slices in 16 reach threshold 8 and two do not
    for gang in [(1, 0, 1, 0), (0, 0, 1, 0)]:
        set_gang_role(bench, gang, [0] * 4, [0])
        bench.model.sizes = [16, 0, 0, 0]
        bench.model.bases = [0, 0, 0, 0]
        bench.mode = MODE_ONE
        bench.configure()
        dut.s_apply.value = 1
        await bench.run(1, source_on=False)
        dut.s_apply.value = 0
        set_marking(bench, 1, [8, 0, 0, 0])
        bench.column.p_command = 0.0
        source = SliceSource(bench, [10**6] * 4, [0], gang[0], gang[1] or gang[3], p_mark=0,
                             p_error=0)
        for count, marked in ((2, False), (3, True)):
            for _ in range(count):
                await send_slice(bench, source, 0, 10)
            await wait_pushed(bench, 0, count)
            index = len(model.marks)
            await command_packet(bench, 0, OP_READ)
            check_decision(bench, index, f"gang {gang}, {count} slices of 3 words in 16",
                           3 * count, marked)
            bench.column.p_command = 1.0
            await bench.drain()
            bench.column.p_command = 0.0
    bench.finish()


# Core cycles that a new marking setting may take from the crosspoint's inputs to its
# decision. The register block drives a commit two cycles after the completing cycle and
# the column registers it once, so the crosspoint must judge with it from its second cycle
# on its inputs to meet the fifth cycle after the commit.
MARK_INPUT_BOUND = 2


@cocotb.test()
async def xp_mark_setting_change(dut):
    bench = await start_bench(dut, 1609, 30000, MODE_FOUR, EVEN_BASES, EVEN_SIZES)
    bench.source = RowSource(bench, [0] * 4, [0])
    bench.column = TbColumn(bench, p_command=0.0)
    model = bench.model
    cls = 0
    settings = {"on": (1, [0] * CLASSES), "off": (0, [0] * CLASSES),
                "threshold 17": (1, [17] * CLASSES)}
    outcomes = []
    for old, new in (("off", "on"), ("on", "off"), ("threshold 17", "on"), ("on", "threshold 17")):
        for delay in range(4):
            set_marking(bench, *settings[old])
            await bench.run(4, source_on=False)
            packet = plain_packet(bench, cls, 4)
            await send_words(bench, packet, packet.words)
            await wait_pushed(bench, cls, 1)
            await bench.run(3, source_on=False)

            # Drive the new setting a number of cycles before the first read
            enable, thresholds = settings[new]
            dut.cfg_mark_enable.value = enable
            dut.cfg_mark_threshold.value = pack(thresholds, D["MARK_THR_W"])
            for _ in range(delay):
                await bench.run(1, source_on=False)
            model.mark_enable, model.mark_thresholds = enable, list(thresholds)
            if delay < MARK_INPUT_BOUND:
                model.mark_either.add(bench.cycle + RD_LAT)
            seen = len(model.mark_seen)
            index = len(model.marks)
            await command_packet(bench, cls, OP_READ)
            await bench.run(RD_LAT + 2, source_on=False)
            wanted = model.marks[index][5] if index < len(model.marks) else None
            if delay < MARK_INPUT_BOUND:
                shown = model.mark_seen[seen][1] if len(model.mark_seen) > seen else None
                used = "new" if shown == wanted else "old" if shown is not None else "none"
            else:
                used = "new"
            outcomes.append(f"{old}->{new} +{delay}: {used}")
            await bench.drain()
    bench.log.info("setting used by the first read, by cycles on the inputs before it: %s",
                   ", ".join(outcomes))
    bench.finish()
