"""Transaction model of the fabric: packets, header checks and outcomes."""

from dataclasses import dataclass, field
from typing import NamedTuple

from crc16 import crc16
from gang import LANES, beats_of, group_of, reassemble, split_packet
from marking import decode_col_mark
from mcq_defs import D, MAX_BYTES, MIN_BYTES, WORD_BYTES, WORD_W

# Outcomes the model predicts for a packet
DELIVER = "deliver"
DROP_PROTOCOL = "protocol"
DROP_MARKED = "marked"
DROP_ERROR = "error"
DELIVER_ERRORED = "errored"
DROP_DISABLED = "disabled"
DISCARDED = "discarded"
MAYBE = "maybe"
DRAIN_DISCARD = "drain"
CREDIT_REFUSED = "refused"
PLANE_EITHER = "plane_either"

# Outcomes where the packet is either delivered whole or never seen
OPTIONAL = (DRAIN_DISCARD, CREDIT_REFUSED, PLANE_EITHER)

# Header fields
MASK_LSB = D["HDR_MASK_LSB"]
MASK_BITS = (1 << D["HDR_MASK_W"]) - 1
LEN_LSB = D["HDR_LEN_LSB"]
LEN_BITS = (1 << D["HDR_LEN_W"]) - 1
CLASS_LSB = D["HDR_CLASS_LSB"]
CLASS_BITS = (1 << D["HDR_CLASS_W"]) - 1
CHECKED_W = D["HDR_CHECKED_W"]
CRC_LSB = D["HDR_CRC_LSB"]
CRC_BITS = (1 << D["HDR_CRC_W"]) - 1
PLANE_LSB = D["HDR_PLANE_LSB"]
PLANE_BITS = (1 << D["HDR_PLANE_W"]) - 1
SEQ_LSB = D["HDR_SEQ_LSB"]
SEQ_BITS = (1 << D["HDR_SEQ_W"]) - 1
SOURCE_LSB = D["HDR_SOURCE_LSB"]
SOURCE_BITS = (1 << D["HDR_SOURCE_W"]) - 1
RES_LSB = D["HDR_RES_LSB"]
RES_BITS = (1 << D["HDR_RES_W"]) - 1
RES_SATURATED = D["RES_SATURATED"]
HEADER_W = D["HDR_W"]

# Link cycles after a COL_MARK commit write within which the old setting may still apply
MARK_COMMIT_SETTLE = 4

# Residence bound: the fixed offset in core and link cycles, each with one core
# cycle more for a start on two words and for an input gang, the crossing term
# in link cycles, and the earlier words that an egress wait can cover
OFFSET_CORE_CYCLES = 9
OFFSET_LINK_CYCLES = 3
UNCERTAINTY_LINK_CYCLES = 2
EARLIER_WORDS = D["EG_FIFO_DEPTH"]

# Packet identity sits at the start of the payload, above the 128-bit header,
# whose bits from the CRC up are sent as zero
IDENT_LSB = HEADER_W
IDENT_BITS = (1 << 32) - 1
PAYLOAD_LSB = IDENT_LSB + 32


def words_of(length):
    return (length + WORD_BYTES - 1) // WORD_BYTES


def class_count(mode):
    return {D["MODE_ONE"]: 1, D["MODE_TWO"]: 2, D["MODE_FOUR"]: 4}[mode]


def header_value(mask, length, cls, plane=0, seq=0):
    checked = ((mask & MASK_BITS) << MASK_LSB) | ((length & LEN_BITS) << LEN_LSB)
    checked |= (cls & CLASS_BITS) << CLASS_LSB
    checked |= ((plane & PLANE_BITS) << PLANE_LSB) | ((seq & SEQ_BITS) << SEQ_LSB)
    return checked


@dataclass
class Packet:
    ident: int
    src: int
    mask: int
    cls: int
    length: int
    words: list
    tuser: list
    arrival: int = 0
    crc_ok: bool = True
    gap_after: int = None
    gap_cycles: int = 2
    outcome: str = None
    charge: int = 0
    sent_cycle: int = None
    in_cycle: int = None
    delivered: dict = field(default_factory=dict)
    poisoned: set = field(default_factory=set)
    discard: dict = field(default_factory=dict)
    altered: dict = field(default_factory=dict)
    link_lost: bool = False
    maybe_marked: bool = False
    stats_free: bool = False
    src_gang: bool = False
    gang_outputs: frozenset = frozenset()
    lane_frames: list = None
    lane_gaps: dict = field(default_factory=dict)
    lanes_open: int = 0
    plane: int = 0
    seq: int = 0
    plane_drop: bool = False
    stamp: dict = field(default_factory=dict)
    stamped_seen: dict = field(default_factory=dict)
    residence: bool = False
    residence_seen: dict = field(default_factory=dict)
    residence_timing: dict = field(default_factory=dict)
    lane_in: dict = field(default_factory=dict)
    congested: dict = field(default_factory=dict)
    congested_seen: dict = field(default_factory=dict)

    @property
    def declared_words(self):
        return words_of(self.length)

    def outputs(self, num_ports):
        return [port for port in range(num_ports) if (self.mask >> port) & 1]


def build_packet(rng, ident, src, mask, cls, length, sent_words=None, crc_ok=True,
                 tuser_word=None, arrival=0, plane=0, seq=0):
    """Build the words an adapter puts on the link, header CRC included."""
    if sent_words is None:
        sent_words = max(1, words_of(length))
    checked = header_value(mask, length, cls, plane, seq)
    crc = crc16(checked, CHECKED_W)
    if not crc_ok:
        crc ^= 1 << rng.randrange(D["HDR_CRC_W"])
    first = checked | (crc << CRC_LSB) | ((ident & IDENT_BITS) << IDENT_LSB)
    first |= rng.getrandbits(WORD_W - PAYLOAD_LSB) << PAYLOAD_LSB
    words = [first] + [rng.getrandbits(WORD_W) for _ in range(sent_words - 1)]
    tuser = [0] * sent_words
    if tuser_word is not None:
        tuser[tuser_word] = 1
    return Packet(ident=ident, src=src, mask=mask, cls=cls, length=length,
                  words=words, tuser=tuser, crc_ok=crc_ok, arrival=arrival, plane=plane, seq=seq)


def header_crc_ok(word):
    checked = word & ((1 << CHECKED_W) - 1)
    return crc16(checked, CHECKED_W) == (word >> CRC_LSB) & CRC_BITS


def corrupt_header(packet, bits):
    """Flip header bits after the CRC was made, as a link error would.

    Every flip of one to three bits of [79:0] fails CRC-16/CCITT, whose distance
    over 80 bits is four, so the header falls under rule 2 whatever it names.
    """
    if not 1 <= len(set(bits)) <= 3 or any(bit >= CRC_LSB + D["HDR_CRC_W"] for bit in bits):
        raise ValueError(f"header flips {bits} are not one to three bits of [79:0]")
    for bit in set(bits):
        packet.words[0] ^= 1 << bit
    packet.crc_ok = header_crc_ok(packet.words[0])
    if packet.crc_ok:
        raise AssertionError(f"header of packet {packet.ident} still checks after flips {bits}")


def stamped_header(word, row):
    """Header word as the switch delivers it with source stamping on."""
    field_bits = SOURCE_BITS << SOURCE_LSB
    return (word & ~field_bits) | ((row & SOURCE_BITS) << SOURCE_LSB)


def residence_of(word):
    return (word >> RES_LSB) & RES_BITS


def with_residence(word, value):
    return (word & ~(RES_BITS << RES_LSB)) | ((value & RES_BITS) << RES_LSB)


class ResidenceTiming(NamedTuple):
    """Times of one copy in ps: port to port less the fixed offset, and the allowance.

    The allowance is the egress wait plus the crossing term, and a residence
    of `core` ps per core cycle must leave between zero and the allowance of
    the base.
    """
    base: int
    allowance: int
    core: int


def residence_offset(packet, output_gang):
    """Core and link cycles of the fixed offset for a copy of the packet at an output."""
    words = beats_of(packet.declared_words) if output_gang else packet.declared_words
    core = OFFSET_CORE_CYCLES + (1 if words > 1 else 0) + (1 if packet.src_gang else 0)
    return core, OFFSET_LINK_CYCLES


def residence_fits(value, timing):
    """Whether a residence read in a header agrees with the times the testbench saw.

    A saturated value stands for any residence from 0xFFFF up, so only its
    lower side is checked.
    """
    slack = timing.base - value * timing.core
    if value == RES_SATURATED:
        return slack >= 0
    return 0 <= slack <= timing.allowance


def residence_range(timing):
    """Lowest and highest residence, saturated, that the times allow."""
    high = timing.base // timing.core
    low = -((timing.allowance - timing.base) // timing.core)
    return min(max(low, 0), RES_SATURATED), min(max(high, 0), RES_SATURATED)


def copy_residence(packet, port):
    """Lowest and highest residence of a copy as MAX_RES takes it, or None if untimed.

    A stamped header carries the value that MAX_RES is given, so a copy that
    was stamped gives it exactly.
    """
    timing = packet.residence_timing.get(port)
    if timing is None:
        return None
    seen = packet.residence_seen.get(port)
    sent = residence_of(packet.words[0])
    if seen is not None and residence_fits(seen, timing) and (
            packet.residence is True or (packet.residence is None and seen != sent)):
        return seen, seen
    return residence_range(timing)


def header_variants(packet, port, expected):
    """Words the copy at `port` may carry, after the stamp decision of that copy."""
    if not expected:
        return [expected]
    stamp = packet.stamp.get(port, packet.stamp.get(None, False))
    stamped = [stamped_header(expected[0], packet.src)] + list(expected[1:])
    if stamp is None:
        return [expected, stamped] if stamped != expected else [expected]
    return [stamped] if stamp else [expected]


def ident_of(word):
    return (word >> IDENT_LSB) & IDENT_BITS


def gap_inside(packet):
    """A gap that meets the packet open, before its tlast and its declared last word."""
    return (packet.gap_after is not None
            and packet.gap_after < min(len(packet.words), packet.declared_words))


def lane_faults(packet):
    """Per lane of a gang packet: words written before the lane closed, and why it closed.

    The reason is "gap", "short", "long" or None, and the count includes no filler.
    """
    beats = beats_of(packet.declared_words)
    faults = []
    for lane, (data, _) in enumerate(split_packet(packet)):
        gap = packet.lane_gaps.get(lane)
        if gap is not None and gap[0] < min(len(data), beats):
            faults.append((gap[0], "gap"))
        elif len(data) < beats:
            faults.append((len(data), "short"))
        elif len(data) > beats:
            faults.append((beats, "long"))
        else:
            faults.append((beats, None))
    return faults


def gang_errored(packet):
    faults = lane_faults(packet)
    return (any(reason for _, reason in faults)
            or any(any(user) for _, user in split_packet(packet)))


def gang_link_loss(packet):
    return any(reason == "gap" for _, reason in lane_faults(packet))


def gang_length_error(packet):
    return any(reason in ("short", "long") for _, reason in lane_faults(packet))


def gang_written(packet):
    """Slice words of a gang packet as written, errored filler in place of lost words."""
    beats = beats_of(packet.declared_words)
    lanes = []
    for (data, _), (good, _) in zip(split_packet(packet), lane_faults(packet)):
        lanes.append(data[:good] + [0] * (beats - good))
    return lanes


def errored_frame(packet):
    """Words an errored packet leaves in its crosspoint, the error on the last one."""
    if packet.src_gang:
        return reassemble(gang_written(packet), packet.declared_words)
    if gap_inside(packet):
        return packet.words[:packet.gap_after] + [0]
    return packet.words[:min(len(packet.words), packet.declared_words)]


class FabricModel:
    """Predicts what the switch does with each packet as an adapter sent it."""

    def __init__(self, num_ports, mode=None, out_enable=None, cut_through=False, in_enable=None):
        self.num_ports = num_ports
        self.mode = D["MODE_ONE"] if mode is None else mode
        self.row_modes = [self.mode] * num_ports
        self.out_enable = (1 << num_ports) - 1 if out_enable is None else out_enable
        self.in_enable = (1 << num_ports) - 1 if in_enable is None else in_enable
        self.cut_through = cut_through
        self.thresholds = {}
        self.gangs = set()
        self.pending = set()
        self.held_mask = 0
        self.plane_id = 0
        self.plane_check = False
        self.stamp_source = False
        # The other (plane id, check) that a header may meet while a commit is open
        self.plane_window = None
        self.stamp_window = None
        self.stamp_residence = False
        self.residence_window = None
        self.col_mark = {}
        self.marking_spans = {}

    # Gang state
    def is_ganged(self, port):
        return group_of(port) in self.gangs

    def group_bits(self, groups):
        return sum(0xF << (LANES * group) for group in groups)

    def forbidden_bits(self):
        """Mask bits that are header rule 2: gang members and every bit of a pending group."""
        members = sum(0xE << (LANES * group) for group in self.gangs)
        return members | self.group_bits(self.pending)

    def stamp(self, packet):
        """Freeze the gang roles, plane verdict and stamp of a packet when its adapter sends it."""
        packet.src_gang = self.is_ganged(packet.src)
        packet.gang_outputs = frozenset(port for port in packet.outputs(self.num_ports)
                                        if self.is_ganged(port) and port % LANES == 0)
        packet.plane_drop = ((self.in_enable >> packet.src) & 1 == 1
                             and self.wrong_plane(packet) and packet.crc_ok)
        stamp = self.stamp_source
        if self.stamp_window is not None and self.stamp_window != stamp:
            stamp = None
        packet.stamp = {None: stamp}
        residence = self.stamp_residence
        if self.residence_window is not None and self.residence_window != residence:
            residence = None
        packet.residence = residence

    # Congestion marking per column, with the link cycles in which it may be on
    def set_col_mark(self, column, value, cycle):
        """Follow a COL_MARK value applied to a column by a commit in a link cycle.

        A span of possible marking opens at the commit that enables it and
        closes a few cycles after the one that disables it, because the new
        setting reaches the crosspoints only after the write.
        """
        was = decode_col_mark(self.col_mark.get(column, 0))[1]
        now = decode_col_mark(value)[1]
        self.col_mark[column] = value
        spans = self.marking_spans.setdefault(column, [])
        if now and not was:
            spans.append([cycle, None])
        elif was and not now and spans:
            spans[-1][1] = cycle + MARK_COMMIT_SETTLE

    def marking_possible(self, column, first, last):
        """Whether the column may have marked a packet between two link cycles."""
        for start, end in self.marking_spans.get(column, ()):
            if start <= last and (end is None or end >= first):
                return True
        return False

    def marking_reset(self, cycle):
        for column in list(self.col_mark):
            self.set_col_mark(column, 0, cycle)
        self.col_mark = {}

    # Plane check, a case of header rule 2
    def wrong_plane(self, packet, plane_id=None, check=None):
        plane_id = self.plane_id if plane_id is None else plane_id
        check = self.plane_check if check is None else check
        return check and packet.plane != plane_id

    def predict(self, packet):
        if not (self.in_enable >> packet.src) & 1:
            return DROP_DISABLED
        if (not packet.crc_ok
                or packet.cls >= class_count(self.row_modes[packet.src])
                or packet.length == 0
                or packet.length > MAX_BYTES
                or packet.mask == 0
                or packet.mask >> self.num_ports
                or packet.mask & self.forbidden_bits()):
            return DROP_PROTOCOL
        wrong = self.wrong_plane(packet)
        if self.plane_window is not None and wrong != self.wrong_plane(packet, *self.plane_window):
            return PLANE_EITHER
        if wrong:
            return DROP_PROTOCOL
        if (packet.length % 4
                or packet.length < MIN_BYTES
                or packet.mask & ~self.out_enable):
            return DROP_MARKED
        if self.is_ganged(packet.src):
            errored = gang_errored(packet)
        else:
            errored = (len(packet.words) != packet.declared_words
                       or any(packet.tuser)
                       or packet.gap_after is not None)
        if errored:
            return DROP_ERROR
        return DELIVER

    def set_row_mode(self, row, mode):
        self.row_modes[row] = mode

    def set_column(self, column, cut_through, threshold):
        if cut_through:
            self.thresholds[column] = threshold
        else:
            self.thresholds.pop(column, None)

    # Predict the outcome at one output
    # A cut-through push before the packet is complete delivers it errored. The push
    # is taken to come when the threshold is reached, which holds only if the packet is
    # then at the head of its crosspoint, so a test that expects an errored delivery
    # must send it to an empty crosspoint.
    def outcome_at(self, packet, port):
        outcome = packet.outcome if packet.outcome is not None else self.predict(packet)
        if port in packet.discard and outcome == DELIVER:
            return DISCARDED if packet.discard[port][1] else MAYBE
        threshold = self.thresholds.get(port)
        if outcome != DROP_ERROR or threshold is None:
            return outcome
        if max(threshold, 1) < self.progress_at_error(packet, port):
            return DELIVER_ERRORED
        return outcome

    # Words (port column) or beats (gang column) written when the error closes the packet
    def progress_at_error(self, packet, port):
        if not packet.src_gang:
            # A port to an output gang is always store-and-forward
            if port in packet.gang_outputs:
                return 0
            return len(errored_frame(packet))
        beats = min(good for good, _ in lane_faults(packet))
        if port in packet.gang_outputs:
            return beats
        return min(packet.declared_words, LANES * beats)

    def charge(self, packet):
        """Words of the packet the adapter charges, before slicing by gang."""
        if self.predict(packet) in (DROP_PROTOCOL, DROP_DISABLED):
            return 0
        return packet.declared_words

    def set_plane(self, plane_id, check, stamp_source):
        self.plane_id = plane_id
        self.plane_check = check
        self.stamp_source = stamp_source

    def crosspoints(self, packet, words):
        """Per lane of the input, the (column, words) that a packet of `words` occupies.

        A port input has one lane. A slice is S words where the row or the column is ganged.
        """
        src_gang = self.is_ganged(packet.src)
        lanes = LANES if src_gang else 1
        beats = beats_of(words)
        result = []
        for lane in range(lanes):
            columns = []
            for port in packet.outputs(self.num_ports):
                if self.is_ganged(port):
                    if src_gang:
                        columns.append((port + lane, beats))
                    else:
                        columns.extend((port + index, beats) for index in range(LANES))
                else:
                    columns.append((port, beats if src_gang else words))
            result.append(columns)
        return result

    def input_slots(self, src, words):
        """Link cycles a packet takes at its input: beats at a gang, words at a port."""
        return beats_of(words) if self.is_ganged(src) else words

    def output_slots(self, packet, port):
        return beats_of(packet.declared_words) if self.is_ganged(port) else packet.declared_words


class OutputQueuedReference:
    """Ideal output-queued switch with the same port rate, one word per link cycle."""

    def __init__(self, num_ports):
        self.free_at = [0] * num_ports
        self.busy = [[] for _ in range(num_ports)]

    def arrive(self, packet, num_ports, slots=None):
        for port in packet.outputs(num_ports):
            start = max(packet.arrival, self.free_at[port])
            end = start + (slots(packet, port) if slots else packet.declared_words)
            self.busy[port].append((start, end))
            self.free_at[port] = end

    def words_in(self, port, first, last):
        total = 0
        for start, end in self.busy[port]:
            total += max(0, min(end, last) - max(start, first))
        return total
