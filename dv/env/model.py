"""Transaction model of the fabric: packets, header checks and outcomes."""

from dataclasses import dataclass, field

from crc16 import crc16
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

# Outcomes where the packet is either delivered whole or never seen
OPTIONAL = (DRAIN_DISCARD, CREDIT_REFUSED)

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

# Packet identity sits in the payload right above the header CRC
IDENT_LSB = CRC_LSB + D["HDR_CRC_W"]
IDENT_BITS = (1 << 32) - 1
PAYLOAD_LSB = IDENT_LSB + 32


def words_of(length):
    return (length + WORD_BYTES - 1) // WORD_BYTES


def class_count(mode):
    return {D["MODE_ONE"]: 1, D["MODE_TWO"]: 2, D["MODE_FOUR"]: 4}[mode]


def header_value(mask, length, cls):
    checked = ((mask & MASK_BITS) << MASK_LSB) | ((length & LEN_BITS) << LEN_LSB)
    checked |= (cls & CLASS_BITS) << CLASS_LSB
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

    @property
    def declared_words(self):
        return words_of(self.length)

    def outputs(self, num_ports):
        return [port for port in range(num_ports) if (self.mask >> port) & 1]


def build_packet(rng, ident, src, mask, cls, length, sent_words=None, crc_ok=True,
                 tuser_word=None, arrival=0):
    """Build the words an adapter puts on the link, header CRC included."""
    if sent_words is None:
        sent_words = max(1, words_of(length))
    checked = header_value(mask, length, cls)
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
                  words=words, tuser=tuser, crc_ok=crc_ok, arrival=arrival)


def ident_of(word):
    return (word >> IDENT_LSB) & IDENT_BITS


def gap_inside(packet):
    """A gap that meets the packet open, before its tlast and its declared last word."""
    return (packet.gap_after is not None
            and packet.gap_after < min(len(packet.words), packet.declared_words))


def errored_frame(packet):
    """Words an errored packet leaves in its crosspoint, the error on the last one."""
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

    def predict(self, packet):
        if not (self.in_enable >> packet.src) & 1:
            return DROP_DISABLED
        if (not packet.crc_ok
                or packet.cls >= class_count(self.row_modes[packet.src])
                or packet.length == 0
                or packet.length > MAX_BYTES
                or packet.mask == 0
                or packet.mask >> self.num_ports):
            return DROP_PROTOCOL
        if (packet.length % 4
                or packet.length < MIN_BYTES
                or packet.mask & ~self.out_enable):
            return DROP_MARKED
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
        if max(threshold, 1) < len(errored_frame(packet)):
            return DELIVER_ERRORED
        return outcome

    def charge(self, packet):
        """Words the adapter charges in every crosspoint of the mask."""
        if self.predict(packet) in (DROP_PROTOCOL, DROP_DISABLED):
            return 0
        return packet.declared_words


class OutputQueuedReference:
    """Ideal output-queued switch with the same port rate, one word per link cycle."""

    def __init__(self, num_ports):
        self.free_at = [0] * num_ports
        self.busy = [[] for _ in range(num_ports)]

    def arrive(self, packet, num_ports):
        for port in packet.outputs(num_ports):
            start = max(packet.arrival, self.free_at[port])
            end = start + packet.declared_words
            self.busy[port].append((start, end))
            self.free_at[port] = end

    def words_in(self, port, first, last):
        total = 0
        for start, end in self.busy[port]:
            total += max(0, min(end, last) - max(start, first))
        return total
