"""Congestion marking at a held output, per class and against the sender's bit."""

import os

import cocotb

from drain import commit_command, drain_row, set_row_modes
from fabric_env import FabricEnv
from gang import LANES, beats_of
from marking import (COL_MARK_WRITABLE, MARK_FLAG, THRESHOLD_NEVER, OccupancyLedger,
                     decode_col_mark, encode_col_mark, mark_decision)
from mcq_defs import CLASSES, MAX_WORDS, MIN_BYTES, MODE_FOUR, MODE_ONE, MODE_TWO
from mcq_regs import regs
from test_gang_traffic import ONE_GANG
from traffic import sparse_masks, stream

PORTS = int(os.environ.get("MCQ_NUM_PORTS", "32"))
WORD_BYTES = 32

# Plug of the held output: more words than the egress FIFO and the port
# register take, so the rest waits in the plug's crosspoint. An output gang
# takes slices, a quarter of the words on each lane.
PLUG_PACKETS = 3
PLUG_WORDS = MAX_WORDS
EGRESS_WORDS = 16

# Link cycles after the last word at the port by which every word is written
WRITE_SETTLE = 32


def at(*sizes):
    """Register a test at the listed port counts only."""
    def register(function):
        return cocotb.test()(function) if PORTS in sizes else function
    return register


def length_of(rng, words):
    """A random byte length in 4-byte steps that takes exactly `words` words."""
    low = max(MIN_BYTES, WORD_BYTES * (words - 1) + 4)
    return rng.randrange(low, WORD_BYTES * words + 1, 4)


def slice_length(rng, beats):
    """A random byte length whose packet takes exactly `beats` slices of a gang."""
    words = rng.randint(LANES * (beats - 1) + 1, min(LANES * beats, MAX_WORDS))
    return length_of(rng, words)


def fill_words(rng, anchors, limit, head=True, largest=MAX_WORDS):
    """Word counts in arrival order whose drained holds meet each anchor exactly.

    For each anchor t a one-word packet holds exactly t words when read and
    the packet after it holds t - 1. Random packets fill the gaps, and with
    `head` more go in front up to `limit` words.
    """
    tail = []
    total = 0
    for anchor in sorted(anchors):
        if anchor - 1 < total or anchor > limit:
            raise ValueError(f"anchor {anchor} does not fit after {total} words within {limit}")
        while anchor - 1 - total > largest:
            words = rng.randint(1, largest)
            tail.append(words)
            total += words
        if anchor - 1 > total:
            tail.append(anchor - 1 - total)
            total = anchor - 1
        tail.append(1)
        total += 1
    while head and total < limit:
        words = rng.randint(1, min(largest, limit - total))
        tail.append(words)
        total += words
        if rng.random() < 0.15:
            break
    return tail[::-1]


async def set_marks(env, column, thresholds, enabled):
    """Write COL_MARK of a column and commit it, and let the setting settle."""
    value = encode_col_mark(thresholds, enabled)
    await env.write_reg(regs.REG_COL_MARK(column), value)
    await env.write_reg(regs.REG_COL_COMMIT, commit_command(column))
    await env.cycles(4)
    env.log.info("marking: column %d thresholds %s, marking %s", column, list(thresholds),
                 "on" if enabled else "off")


def column_setting(env, column):
    return decode_col_mark(env.model.col_mark.get(column, regs.COL_MARK_RESET))


def region_of(env, src, cls):
    return env.adapters[src].region_sizes[cls]


def counts(packets, out):
    marked = sum(1 for packet in packets if packet.congested.get(out))
    return marked, len(packets) - marked


class HeldFill:
    """Fill crosspoints of one held output, then release it with no further write.

    A plug from another input fills the egress FIFO first, so no packet of the
    fill is read before every one of its words is written. Occupancy is in
    slices where the input or the output is a gang.
    """

    def __init__(self, env, out, plug_src):
        self.env = env
        self.out = out
        self.plug_src = plug_src
        self.ledger = OccupancyLedger()
        self.plug = []
        self.fill = []
        self.lanes = [out + lane for lane in range(LANES)] if env.is_ganged(out) else [out]

    def sliced(self, src):
        return self.env.is_ganged(src) or self.env.is_ganged(self.out)

    def units(self, packet):
        words = packet.declared_words
        return beats_of(words) if self.sliced(packet.src) else words

    def length(self, src, units):
        rng = self.env.rng
        return slice_length(rng, units) if self.sliced(src) else length_of(rng, units)

    async def hold(self):
        env = self.env
        for lane in self.lanes:
            env.sinks[lane].pause = True
        count = PLUG_PACKETS * (LANES if len(self.lanes) > 1 else 1)
        for _ in range(count):
            packet = env.new_packet(self.plug_src, 1 << self.out, 0,
                                    length_of(env.rng, PLUG_WORDS))
            env.offer(packet)
            self.plug.append(packet)
        await self.written(self.plug)
        env.log.info("hold: output %d held, plug of %d packets from input %d", self.out,
                     count, self.plug_src)

    def send(self, src, cls, units, sender_bits=None):
        """Offer packets that take the given words or slices, from one input and class."""
        env = self.env
        packets = []
        for index, count in enumerate(units):
            packet = env.new_packet(src, 1 << self.out, cls, self.length(src, count))
            if sender_bits is not None and sender_bits[index]:
                packet.words[0] |= MARK_FLAG
            env.offer(packet)
            self.ledger.write(src, self.out, cls, packet.ident, count)
            packets.append(packet)
        self.fill.extend(packets)
        return packets

    async def written(self, packets, limit=3000):
        env = self.env
        start = env.cycle
        while any(packet.in_cycle is None for packet in packets):
            if env.cycle - start > limit:
                env.error(f"hold: {len(packets)} packets not accepted within {limit} link cycles")
                break
            await env.cycles(4)
        await env.cycles(WRITE_SETTLE)

    def predict(self):
        """Mark each fill packet from the ledger and each plug packet where its bounds agree."""
        env = self.env
        thresholds, enabled = column_setting(env, self.out)
        for (src, out, cls), queue in list(self.ledger.queues.items()):
            marks = self.ledger.expected_marks(src, out, cls, region_of(env, src, cls),
                                               thresholds[cls], enabled)
            for packet in self.fill:
                if packet.src == src and packet.cls == cls:
                    packet.congested[out] = marks[packet.ident]

        # A plug packet holds at least one word and at most its own and the later ones
        remaining = sum(self.units(packet) for packet in self.plug)
        region = region_of(env, self.plug_src, 0)
        for packet in self.plug:
            low = mark_decision(1, region, thresholds[0], enabled)
            high = mark_decision(remaining, region, thresholds[0], enabled)
            if low == high:
                packet.congested[self.out] = high
            remaining -= self.units(packet)

    async def release(self):
        """Release the output after every fill word is written, drain and check."""
        env = self.env
        await self.written(self.fill)
        self.predict()
        marked, plain = counts(self.fill, self.out)
        env.log.info("hold: %d fill packets written, %d to be marked and %d not, releasing "
                     "output %d", len(self.fill), marked, plain, self.out)
        for lane in self.lanes:
            env.sinks[lane].pause = False
        await env.drain(limit=8000)
        self.check_plug()
        self.ledger.clear()
        fill, self.fill, self.plug = self.fill, [], []
        return fill

    def check_plug(self):
        """Expect the plug to have left ahead of the fill, so the fill was read after the hold."""
        env = self.env
        seen = [packet.delivered.get(self.out) for packet in self.fill]
        if not self.fill or None in seen:
            return
        first = min(seen)
        ahead = sum(env.model.output_slots(packet, self.out) for packet in self.plug
                    if packet.delivered.get(self.out, first) < first)
        if ahead < EGRESS_WORDS:
            env.error(f"hold: only {ahead} plug words a lane left output {self.out} ahead of the "
                      f"fill, so the fill may have been read before it was complete")


def expect_mixed(env, packets, out, what):
    marked, plain = counts(packets, out)
    env.log.info("%s: %d packets marked and %d not", what, marked, plain)
    if not marked or not plain:
        env.error(f"{what}: the fill gives {marked} marked and {plain} unmarked packets, "
                  f"expected both")


def boundary(env, packets, out, anchor, what, units=None):
    """Expect the packet that holds exactly `anchor` words to be marked and the next not."""
    units = units or (lambda packet: packet.declared_words)
    holds = []
    remaining = sum(units(packet) for packet in packets)
    for packet in packets:
        holds.append((remaining, packet))
        remaining -= units(packet)
    at = [packet for held, packet in holds if held == anchor]
    below = [packet for held, packet in holds if held == anchor - 1]
    if not at or not below:
        env.error(f"{what}: no packet holds exactly {anchor} and {anchor - 1} words")
        return
    env.log.info("%s: packet %d holds %d words (marked %s), packet %d holds %d (marked %s)",
                 what, at[0].ident, anchor, at[0].congested.get(out), below[0].ident, anchor - 1,
                 below[0].congested.get(out))
    if not at[0].congested.get(out) or below[0].congested.get(out):
        env.error(f"{what}: the anchor of {anchor} words is not on the marking boundary")


def self_check(env):
    """Compare the marking fields with the register header."""
    for cls in range(CLASSES):
        if regs.COL_MARK_THR_MASK(cls) != encode_col_mark(
                [0x1F if index == cls else 0 for index in range(cls + 1)], False):
            env.error(f"COL_MARK threshold mask of class {cls} differs from the specification")
    if regs.COL_MARK_ENABLE != encode_col_mark([], True):
        env.error("COL_MARK enable bit differs from the specification")
    if regs.specified:
        env.log.info("marking: register names taken from the specification, not the header: %s",
                     ", ".join(regs.specified))


async def marking_env(dut, seed, cycles, mode=MODE_ONE):
    env = FabricEnv(dut, seed=seed, mode=mode, credit_delay=8, cycle_limit=cycles)
    await env.start()
    self_check(env)
    return env


@at(4)
async def test_held_fill(dut):
    """One input fills a held output in one class, marks exact at the boundary and when full."""
    env = await marking_env(dut, 4101, 40000)
    out, src, plug = 2, 0, 1
    region = region_of(env, src, 0)

    # Mark from 8k words on, with a packet at exactly 8k words and one at 8k - 1
    threshold = env.rng.randint(5, 10)
    anchor = threshold * region // 16
    await set_marks(env, out, [threshold, 0, 0, 0], True)
    fill = HeldFill(env, out, plug)
    await fill.hold()
    words = fill_words(env.rng, [anchor], region)
    env.log.info("fill: %d packets of %d words in all, threshold %d of 16 of %d words",
                 len(words), sum(words), threshold, region)
    packets = fill.send(src, 0, words)
    await fill.release()
    expect_mixed(env, packets, out, "fill")
    boundary(env, packets, out, anchor, "fill")

    # Fill the region exactly, so a threshold of 16 marks the first packet only
    await set_marks(env, out, [16, 0, 0, 0], True)
    await fill.hold()
    words = fill_words(env.rng, [region], region)
    env.log.info("full: %d packets of %d words in all, threshold 16", len(words), sum(words))
    packets = fill.send(src, 0, words)
    await fill.release()
    boundary(env, packets, out, region, "full")
    env.finish()


@at(4)
async def test_class_thresholds(dut):
    """Rows in one-, two- and four-class mode fill one held output under four thresholds."""
    env = await marking_env(dut, 4102, 60000)
    out, plug = 1, 3
    await set_row_modes(env, [1], MODE_TWO, [64, 64])
    await set_row_modes(env, [2], MODE_FOUR, [32, 32, 32, 32])
    thresholds = [6, 9, 4, 12]
    await set_marks(env, out, thresholds, True)

    # Place an anchor for each row and class where 16 H equals k Z
    fill = HeldFill(env, out, plug)
    await fill.hold()
    groups = []
    for src, classes in ((0, 1), (1, 2), (2, 4)):
        for cls in range(classes):
            region = region_of(env, src, cls)
            anchor = thresholds[cls] * region // 16
            words = fill_words(env.rng, [anchor], region)
            groups.append((src, cls, anchor, fill.send(src, cls, words)))
            env.log.info("classes: input %d class %d, region %d, threshold %d, %d packets of "
                         "%d words", src, cls, region, thresholds[cls], len(words), sum(words))
    await fill.release()
    for src, cls, anchor, packets in groups:
        what = f"input {src} class {cls}"
        expect_mixed(env, packets, out, what)
        boundary(env, packets, out, anchor, what)
    env.finish()


@at(4)
async def test_repartition(dut):
    """The same fill before and after the row is drained to other region sizes."""
    env = await marking_env(dut, 4103, 60000)
    out, src, plug = 3, 0, 1
    threshold = 8
    await set_marks(env, out, [threshold, threshold, 0, 0], True)

    # Anchors exact under 80 and 50 words, the fill within both
    words = fill_words(env.rng, [40, 25], 48)
    env.log.info("repartition: %d packets of %d words in all, threshold %d", len(words),
                 sum(words), threshold)
    fill = HeldFill(env, out, plug)
    settings = [(None, None, 0, None), (MODE_ONE, [80], 0, 40), (MODE_FOUR, [28, 50, 36, 14], 1, 25)]
    for mode, regions, cls, anchor in settings:
        if mode is not None:
            await drain_row(env, src, mode, regions)
        region = region_of(env, src, cls)
        await fill.hold()
        packets = fill.send(src, cls, words)
        await fill.release()
        what = f"region {region} class {cls}"
        marked, plain = counts(packets, out)
        env.log.info("repartition: %s, %d marked and %d not", what, marked, plain)
        if anchor is not None:
            boundary(env, packets, out, anchor, what)
    env.finish()


@at(4)
async def test_sender_bit(dut):
    """Packets sent with the mark bit leave with it, and count only where the switch marks."""
    env = await marking_env(dut, 4104, 60000)
    ports = env.num_ports

    # Marking off: every header leaves as sent, and nothing is counted
    start = env.cycle
    masks = [1 << port for port in range(ports)] * 2 + sparse_masks(env.rng, ports, 4)

    def sender_bits(packets, share):
        for packet in packets:
            if env.rng.random() < share:
                packet.words[0] |= MARK_FLAG
            yield packet

    for src in range(ports):
        env.attach(src, sender_bits(stream(env, env.rng, src, None, "random", load=0.6,
                                           masks=masks, start=start, stop=start + 800), 0.5))
    env.log.info("sender bit: marking off, half the packets sent with bit 85 set")
    await env.drain(limit=8000)

    # Marking on at a held output, sender's bits mixed through the fill
    out, src, plug = 0, 2, 3
    region = region_of(env, src, 0)
    threshold = 8
    await set_marks(env, out, [threshold, 0, 0, 0], True)
    fill = HeldFill(env, out, plug)
    await fill.hold()
    words = fill_words(env.rng, [threshold * region // 16], region)
    bits = [env.rng.random() < 0.5 for _ in words]
    packets = fill.send(src, 0, words, bits)
    await fill.release()
    marked = sum(1 for packet, bit in zip(packets, bits) if bit and packet.congested[out])
    plain = sum(1 for packet, bit in zip(packets, bits) if bit and not packet.congested[out])
    env.log.info("sender bit: of %d packets sent with the bit, the switch marks %d and not %d",
                 sum(bits), marked, plain)
    if not marked or not plain:
        env.error(f"sender bit: {marked} marked and {plain} unmarked packets carry the sender's "
                  f"bit, expected both")
    env.finish()


@at(4)
async def test_enable_and_limits(dut):
    """Marking off, threshold 0 and thresholds of 17 to 31 under random multicast traffic."""
    env = await marking_env(dut, 4105, 60000, mode=MODE_FOUR)
    ports = env.num_ports
    rng = env.rng
    masks = [1 << port for port in range(ports)] * 2 + sparse_masks(rng, ports, 6)
    never = [rng.randint(THRESHOLD_NEVER, 31) for _ in range(CLASSES)]
    rounds = [
        ("off with thresholds 0", [([0] * CLASSES, False)]),
        ("threshold 0", [([0] * CLASSES, True)]),
        ("thresholds 17 to 31", [(never, True), ([31] * CLASSES, True),
                                 ([THRESHOLD_NEVER] * CLASSES, True), (never, False)]),
        ("per class", [([0, THRESHOLD_NEVER, 0, 31], True), ([31, 0, 31, 0], True),
                       ([0, 0, 0, 0], False), ([0, 25, 0, 25], True)]),
    ]

    def predicted(packets):
        for packet in packets:
            for port in packet.outputs(ports):
                thresholds, enabled = column_setting(env, port)
                if enabled and 0 < thresholds[packet.cls] < THRESHOLD_NEVER:
                    raise ValueError(f"column {port}: threshold {thresholds[packet.cls]} leaves "
                                     f"the mark to timing")
                packet.congested[port] = enabled and thresholds[packet.cls] == 0
            if rng.random() < 0.25:
                packet.words[0] |= MARK_FLAG
            yield packet

    for name, settings in rounds:
        for column in range(ports):
            thresholds, enabled = settings[column % len(settings)]
            await set_marks(env, column, thresholds, enabled)
        before = env.scoreboard.congested
        start = env.cycle
        for src in range(ports):
            env.attach(src, predicted(stream(env, rng, src, None, "random", load=0.7,
                                             masks=masks, start=start, stop=start + 600,
                                             classes=CLASSES)))
        await env.drain(limit=8000)
        env.log.info("limits: %s, %d copies marked by the switch", name,
                     env.scoreboard.congested - before)

    # Expect the reserved bits to read zero and the reset value to be all off
    column = rng.randrange(ports)
    await env.write_reg(regs.REG_COL_MARK(column), 0xFFFF_FFFF)
    seen = await env.read_reg(regs.REG_COL_MARK(column))
    if seen != COL_MARK_WRITABLE:
        env.error(f"COL_MARK of column {column} written all ones reads {seen:#010x}, expected "
                  f"{COL_MARK_WRITABLE:#010x}")
    await env.write_reg(regs.REG_COL_MARK(column), encode_col_mark(*column_setting(env, column)))
    env.finish()


@at(8)
async def test_gangs(dut):
    """Slices of an output gang under the leader's COL_MARK, and of an input gang at a port."""
    env = await marking_env(dut, 4106, 60000)
    env.stats_every_port = True
    await env.set_gangs(ONE_GANG)
    gang, port, plug = 0, 4, 5
    threshold = 6

    # Give the member columns settings that would mark every packet if they were used
    await set_marks(env, gang, [threshold, 0, 0, 0], True)
    for member in range(gang + 1, gang + LANES):
        await set_marks(env, member, [0, 0, 0, 0], True)
    await set_marks(env, port, [threshold, 0, 0, 0], True)
    region = region_of(env, port, 0)
    anchor = threshold * region // 16

    # Fill the held output gang from a port, then a held port from the input gang
    for src, out, plug_src in ((port + 2, gang, plug), (gang, port, plug)):
        fill = HeldFill(env, out, plug_src)
        await fill.hold()
        units = fill_words(env.rng, [anchor], region, largest=beats_of(MAX_WORDS))
        env.log.info("gangs: input %d to output %d, %d packets of %d slices in all", src, out,
                     len(units), sum(units))
        packets = fill.send(src, 0, units)
        await fill.release()
        what = f"input {src} to output {out}"
        expect_mixed(env, packets, out, what)
        boundary(env, packets, out, anchor, what, fill.units)
    env.finish()
