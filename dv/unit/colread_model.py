# Column reader model

from unit_defs import D

LANES = D["LANES"]
LANE_W = D["LANE_W"]
LANE_CODE_W = D["LANE_CODE_W"]
CHECK_W = D["CHECK_W"]
CODE_W = D["CODE_W"]
STAMP_LSB = CODE_W + D["SIDE_STAMP_LSB"]
STAMP_W = D["SIDE_STAMP_W"]
ERROR_BIT = CODE_W + D["SIDE_ERROR"]
STAMPED_BIT = CODE_W + D["SIDE_STAMPED"]
PARITY_BIT = CODE_W + D["SIDE_PARITY"]
AGED_BIT = CODE_W + D["SIDE_AGED"]
CONGESTED_BIT = CODE_W + D["SIDE_CONGESTED"]
MARK_BIT = D["HDR_MARK_BIT"]
STAMP_MASK = (1 << STAMP_W) - 1
TIME_MASK = (1 << D["TIME_W"]) - 1
RES_LSB = D["HDR_RES_LSB"]
RES_W = D["HDR_RES_W"]
SATURATED = D["RES_SATURATED"]
TICK_PERIOD = 1 << D["AGE_BIT"]
LANE_MASK = (1 << LANE_W) - 1

CLEAN = "clean"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"

# Code positions of the data bits, every position from 3 up that is not a power of two
DATA_POSITIONS = [position for position in range(3, LANE_CODE_W) if position & (position - 1)]
POSITION_TO_BIT = {position: bit for bit, position in enumerate(DATA_POSITIONS)}
assert len(DATA_POSITIONS) == LANE_W

# Worked examples of the code
CODE_EXAMPLES = (
    (0x0000_0000_0000_0001, 0x83),
    (0x0123_4567_89AB_CDEF, 0x9C),
    (0xFFFF_FFFF_FFFF_FFFF, 0xFF),
)


def parity(value):
    return bin(value).count("1") & 1


def hamming(data):
    check = 0
    for bit, position in enumerate(DATA_POSITIONS):
        if (data >> bit) & 1:
            check ^= position
    return check


def lane_check(data):
    check = hamming(data)
    return check | ((parity(data) ^ parity(check)) << 7)


def lane_encode(data):
    return (lane_check(data) << LANE_W) | (data & LANE_MASK)


def lane_decode(code):
    """Return the delivered data of one lane and its status."""
    data = code & LANE_MASK
    stored = (code >> LANE_W) & ((1 << CHECK_W) - 1)
    syndrome = (stored ^ hamming(data)) & 0x7F
    odd = parity(code)
    if syndrome == 0 and not odd:
        return data, CLEAN
    if odd and syndrome < LANE_CODE_W:
        if syndrome in POSITION_TO_BIT:
            data ^= 1 << POSITION_TO_BIT[syndrome]
        return data, CORRECTED
    return data, UNCORRECTABLE


def stored_word(data, first=False, last=False, stamp=0, error=False, flips=(), stamped=False,
                aged=False, congested=False):
    """A word as the crosspoint reads it, with the aged and congested flags outside the side
    parity."""
    word = 0
    for lane in range(LANES):
        word |= lane_encode((data >> (lane * LANE_W)) & LANE_MASK) << (lane * LANE_CODE_W)
    side = 0
    if first:
        side |= (stamp & STAMP_MASK) << STAMP_LSB
        if stamped:
            side |= 1 << STAMPED_BIT
    if last and error:
        side |= 1 << ERROR_BIT
    word |= side | (parity(side) << PARITY_BIT)
    if first and aged:
        word |= 1 << AGED_BIT
    if first and congested:
        word |= 1 << CONGESTED_BIT
    for bit in flips:
        word ^= 1 << bit
    return word


def word_decode(word):
    """Return the delivered data, the word status and each lane's status."""
    data = 0
    lanes = []
    for lane in range(LANES):
        code = (word >> (lane * LANE_CODE_W)) & ((1 << LANE_CODE_W) - 1)
        lane_data, status = lane_decode(code)
        data |= lane_data << (lane * LANE_W)
        lanes.append(status)
    side_fail = parity((word >> STAMP_LSB) & ((1 << (PARITY_BIT - STAMP_LSB + 1)) - 1))
    if side_fail or UNCORRECTABLE in lanes:
        status = UNCORRECTABLE
    elif CORRECTED in lanes:
        status = CORRECTED
    else:
        status = CLEAN
    return data, status, lanes


# Stored bit indices of a lane's data bit and check bit
def data_bit(lane, bit):
    return lane * LANE_CODE_W + bit


def check_bit(lane, bit):
    return lane * LANE_CODE_W + LANE_W + bit


def stamp_source(data, row):
    """Header word as delivered with the read row in its source field."""
    field = ((1 << D["HDR_SOURCE_W"]) - 1) << D["HDR_SOURCE_LSB"]
    return (data & ~field) | (row << D["HDR_SOURCE_LSB"])


def residence_value(word, command_time):
    """Residence of a first word read at a command time, saturated at all ones."""
    stamp = (word >> STAMP_LSB) & STAMP_MASK
    value = (command_time - stamp) & TIME_MASK
    if (word >> AGED_BIT) & 1 or value >= 1 << RES_W:
        return SATURATED
    return value


def age_tick_due(time):
    """Whether the age tick pulses at a count of core cycles from the core reset.

    The tick comes in the cycle after each toggle of the time base bit, so never in the
    first tick period, whose bit has not toggled since the reset.
    """
    return time > TICK_PERIOD and time % TICK_PERIOD == 1


def stamp_residence(data, value):
    """Header word as delivered with a residence in its field."""
    field = ((1 << RES_W) - 1) << RES_LSB
    return (data & ~field) | (value << RES_LSB)


def header(length, cls, mask=1):
    return (mask << D["HDR_MASK_LSB"]) | (length << D["HDR_LEN_LSB"]) | (cls << D["HDR_CLASS_LSB"])


GANG_LANES = 4


class Word:
    def __init__(self, data, flips=()):
        self.data = data
        self.flips = tuple(flips)


class Packet:
    pads = frozenset()
    lane = 0
    slices = None
    source_stamp = False
    residence_stamp = False
    aged = False
    # The crosspoint's congestion decision, carried on this reader's first word
    congested = False
    # Cycles from the arrival stamp to the send, or None to keep the stamp as given
    age = None

    def __init__(self, row, cls, words, stamp=0, error=False, name=""):
        self.stuck = False
        self.dropped_from = None
        self.row = row
        self.cls = cls
        self.words = words
        self.stamp = stamp
        self.error = error
        self.name = name

    def stored(self, index):
        return stored_word(self.words[index].data, first=index == 0,
                           last=index == len(self.words) - 1, stamp=self.stamp,
                           error=self.error, flips=self.words[index].flips,
                           stamped=self.residence_stamp, aged=self.aged and self.lane == 0,
                           congested=self.congested)

    def lane_error(self, lane=0):
        """The error the reader registers with the packet's last word."""
        return self.error or any(word_decode(self.stored(index))[1] == UNCORRECTABLE
                                 for index in range(len(self.words)))

    def __repr__(self):
        return (f"packet {self.name or '?'} row {self.row} class {self.cls} "
                f"({len(self.words)} words)")


class GangPacket(Packet):
    """One packet of an output gang as one lane's reader sees it.

    Word k of the packet is lane k mod 4's word k // 4. Every lane holds ceil(W / 4) words,
    and a lane with no word in the last beat holds a pad there. ``pad_data`` gives the stored
    content of each pad, keyed by (lane, beat), which never reaches the port.
    """

    def __init__(self, row, cls, words, lane, pad_data, stamp=0, error=False, name=""):
        beats = -(-len(words) // GANG_LANES)
        self.packet_words = words
        self.slices = []
        pads = []
        for slice_lane in range(GANG_LANES):
            lane_words = []
            for beat in range(beats):
                index = beat * GANG_LANES + slice_lane
                if index < len(words):
                    lane_words.append(words[index])
                else:
                    lane_words.append(pad_data[(slice_lane, beat)])
                    if slice_lane == lane:
                        pads.append(beat)
            self.slices.append(lane_words)
        super().__init__(row, cls, self.slices[lane], stamp=stamp, error=error, name=name)
        self.lane = lane
        self.pads = frozenset(pads)

    def lane_stored(self, lane, index):
        words = self.slices[lane]
        return stored_word(words[index].data, first=index == 0, last=index == len(words) - 1,
                           stamp=self.stamp, error=self.error, flips=words[index].flips,
                           stamped=self.residence_stamp, aged=self.aged and lane == 0,
                           congested=self.congested and lane == self.lane)

    def lane_poison(self, lane):
        """Whether a lane's reader finds an uncorrectable word in its slice, pads included."""
        return any(word_decode(self.lane_stored(lane, index))[1] == UNCORRECTABLE
                   for index in range(len(self.slices[lane])))

    def lane_error(self, lane):
        """The error a lane reports to the other lanes with its last word."""
        return self.lane_poison(lane) or self.error

    def __repr__(self):
        return (f"gang packet {self.name or '?'} row {self.row} class {self.cls} "
                f"({len(self.packet_words)} words, lane {self.lane} of "
                f"{len(self.words)} with pads {sorted(self.pads)})")


class ColreadModel:
    """Expected egress words and events for the packets read in order."""

    def __init__(self):
        self.egress = []          # (data, last, user, packet)
        self.ecc_events = []      # (status, packet, word index)
        self.packet_events = []   # (class, bytes, poisoned, packet)
        self.residence = []       # packets whose first word reports a residence
        self.marked = 0           # packets whose header the reader marks

    def read(self, packet):
        """Take one packet, or one gang lane's share of it.

        A gang lane's last word carries the error of every lane, and only the leader
        lane reports the packet and its residence.
        """
        if packet.slices is not None:
            self.read_lane(packet)
            return
        poison = False
        delivered_first = None
        for index, word in enumerate(packet.words):
            data, status, _ = word_decode(packet.stored(index))
            last = index == len(packet.words) - 1
            if status != CLEAN:
                self.ecc_events.append((status, packet, index))
            poison |= status == UNCORRECTABLE
            if index == 0:
                if packet.source_stamp:
                    data = stamp_source(data, packet.row)
                data = self.mark_header(packet, data)
                delivered_first = data
                self.residence.append(packet)
            user = last and (poison or packet.error)
            self.egress.append((data, last, user, packet))
            if last:
                length = (delivered_first >> D["HDR_LEN_LSB"]) & ((1 << D["HDR_LEN_W"]) - 1)
                self.packet_events.append((packet.cls, length, int(user), packet))

    def read_lane(self, packet):
        member = packet.lane != 0
        combined = any(packet.lane_error(lane) for lane in range(GANG_LANES))
        count = len(packet.words)
        for index in range(count):
            data, status, _ = word_decode(packet.stored(index))
            last = index == count - 1
            if status != CLEAN:
                self.ecc_events.append((status, packet, index))
            if index in packet.pads:
                data = 0
            if index == 0 and not member and packet.source_stamp:
                data = stamp_source(data, packet.row)
            if index == 0 and not member:
                data = self.mark_header(packet, data)
            if index == 0 and not member:
                self.residence.append(packet)
            self.egress.append((data, last, last and combined, packet))
        if not member:
            header_word = word_decode(packet.lane_stored(0, 0))[0]
            length = (header_word >> D["HDR_LEN_LSB"]) & ((1 << D["HDR_LEN_W"]) - 1)
            self.packet_events.append((packet.cls, length, int(combined), packet))

    def mark_header(self, packet, data):
        """Set the mark bit of a header word, after correction, when its crosspoint marked it."""
        if packet.congested:
            self.marked += 1
            return data | (1 << MARK_BIT)
        return data

    def stamp_header(self, packet, command_time):
        """Write the residence into the expected header of a packet stamped at ingress.

        The stamped flag and the stamp are taken as read, flips included. A gang member's
        first word is no header, whatever its side bits say.
        """
        word = packet.stored(0)
        if packet.lane != 0 or not (word >> STAMPED_BIT) & 1:
            return None
        value = residence_value(word, command_time)
        place = next(place for place, entry in enumerate(self.egress) if entry[3] is packet)
        data, last, user, _ = self.egress[place]
        self.egress[place] = (stamp_residence(data, value), last, user, packet)
        return value

    def drop_from(self, packet, index):
        """Drop a packet's words from ``index`` on under the stuck-egress rule.

        The dropped words never enter the FIFO, so the packet reports no packet event,
        and a filler entry (zero data, last and error) ends it at the port.
        """
        first = next(place for place, entry in enumerate(self.egress) if entry[3] is packet)
        self.egress[first + index:first + len(packet.words)] = [(0, True, True, packet)]
        self.packet_events = [event for event in self.packet_events if event[3] is not packet]
