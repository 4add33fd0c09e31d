"""Fabric adapter model after the line-card logic of the reference switch chip.

The line-card logic follows "Design of a 32x32 Variable-Packet-Size Buffered
Crossbar Switch Chip", section Line Card Logic: VOQs, a packet-size FIFO per
flow, free space per crosspoint, and a count compared with the saved one.
"""

from collections import deque

from crc16 import crc16
from mcq_defs import COUNT_MOD, COUNT_W, CREDIT_COUNTS, D, MODE_FOUR, MODE_ONE, MODE_TWO
from model import DROP_PROTOCOL, class_count

GROUP_LSB = D["CREDIT_GROUP_LSB"]
GROUP_BITS = (1 << D["CREDIT_GROUP_W"]) - 1
MODE_LSB = D["CREDIT_MODE_LSB"]
MODE_BITS = (1 << D["MODE_W"]) - 1
EPOCH_BIT = D["CREDIT_EPOCH"]
RSVD_LSB = D["CREDIT_RSVD_LSB"]
RSVD_BITS = (1 << D["CREDIT_RSVD_W"]) - 1
CHECKED_W = D["CREDIT_CHECKED_W"]
CHECKED_BITS = (1 << CHECKED_W) - 1
CRC_LSB = D["CREDIT_CRC_LSB"]
CRC_BITS = (1 << D["CRC_W"]) - 1
COUNT_BITS = COUNT_MOD - 1


def group_count(mode, num_ports):
    return {MODE_ONE: num_ports // 4, MODE_TWO: num_ports // 2, MODE_FOUR: num_ports}[mode]


def group_slots(mode, group):
    """(column, class) of each count in a credit word."""
    if mode == MODE_ONE:
        return [(4 * group + k, 0) for k in range(CREDIT_COUNTS)]
    if mode == MODE_TWO:
        return [(2 * group + k // 2, k % 2) for k in range(CREDIT_COUNTS)]
    return [(group, k) for k in range(CREDIT_COUNTS)]


def decode_credit(word):
    return {
        "counts": [(word >> (COUNT_W * k)) & COUNT_BITS for k in range(CREDIT_COUNTS)],
        "group": (word >> GROUP_LSB) & GROUP_BITS,
        "mode": (word >> MODE_LSB) & MODE_BITS,
        "epoch": (word >> EPOCH_BIT) & 1,
        "reserved": (word >> RSVD_LSB) & RSVD_BITS,
        "crc_ok": crc16(word & CHECKED_BITS, CHECKED_W) == (word >> CRC_LSB) & CRC_BITS,
    }


class Adapter:
    """One input port's adapter: VOQs, size FIFOs, free space and credit decode."""

    def __init__(self, port, num_ports, model, region_sizes, credit_delay=0, epoch=0, mode=None):
        self.port = port
        self.num_ports = num_ports
        self.model = model
        self.mode = model.row_modes[port] if mode is None else mode
        self.classes = class_count(self.mode)
        self.region_sizes = list(region_sizes)
        self.credit_delay = credit_delay
        self.epoch = epoch
        self.errors = []
        self.stopped = False
        self.reset()

    def reset(self):
        self.voqs = {}
        self.order = deque()
        self.restart()

    def restart(self):
        """Restart after a core reset: full free space, counts at zero, VOQs kept."""
        classes = range(self.classes)
        self.free = [[self.region_sizes[c] for c in classes] for _ in range(self.num_ports)]
        self.sizes = [[deque() for _ in classes] for _ in range(self.num_ports)]
        self.saved = [[0 for _ in classes] for _ in range(self.num_ports)]
        self.delay_line = deque()
        self.blocked = False
        self.words_accepted = 0
        self.words_ignored = 0
        self.counts_applied = 0
        self.unbased = set()

    def reconfigure(self, mode, region_sizes, epoch):
        """Adapter reset after a row drain, with the VOQs kept.

        No packet goes to a column whose group has no base yet, because its
        departure would be folded into the base and its credit lost.
        """
        in_flight = self.delay_line
        self.mode = mode
        self.classes = class_count(mode)
        self.region_sizes = list(region_sizes)
        self.epoch = epoch
        self.restart()
        self.unbased = set(range(group_count(mode, self.num_ports)))

        # Keep the words still on the link, so the mode and epoch filter sees them
        self.delay_line = in_flight

    def core_reset(self, mode, region_sizes):
        """Restart after a core reset, which returns the row to its reset mode and epoch 0."""
        self.mode = mode
        self.classes = class_count(mode)
        self.region_sizes = list(region_sizes)
        self.epoch = 0
        self.restart()

    def group_of(self, column):
        return {MODE_ONE: column // 4, MODE_TWO: column // 2, MODE_FOUR: column}[self.mode]

    def based(self):
        return not self.unbased

    # Queue a packet that arrived at the adapter
    def enqueue(self, packet):
        key = (packet.mask, packet.cls)
        if key not in self.voqs:
            self.voqs[key] = deque()
            self.order.append(key)
        self.voqs[key].append(packet)
        self.blocked = False

    def pending(self):
        return sum(len(queue) for queue in self.voqs.values())

    def has_credit(self, packet, words):
        if words == 0:
            return True
        cls = packet.cls
        return all(self.free[col][cls] >= words and self.group_of(col) not in self.unbased
                   for col in packet.outputs(self.num_ports))

    # Pick the next VOQ head with credit in every crosspoint of its mask
    def pick(self, now):
        if self.stopped or self.blocked or not self.order:
            return None
        for _ in range(len(self.order)):
            key = self.order[0]
            self.order.rotate(-1)
            queue = self.voqs[key]
            if not queue or queue[0].arrival > now:
                continue
            packet = queue[0]
            words = self.model.charge(packet)
            if self.has_credit(packet, words):
                queue.popleft()
                self.charge(packet, words)
                return packet
        self.blocked = True
        return None

    def charge(self, packet, words):
        packet.outcome = self.model.predict(packet)
        packet.charge = words
        if packet.outcome == DROP_PROTOCOL or words == 0:
            return
        for col in packet.outputs(self.num_ports):
            self.free[col][packet.cls] -= words
            self.sizes[col][packet.cls].append(words)

    # Credit words enter a delay line and are applied when due
    def receive_credit(self, word, now):
        self.delay_line.append((now + self.credit_delay, word))

    def tick(self, now):
        while self.delay_line and self.delay_line[0][0] <= now:
            _, word = self.delay_line.popleft()
            self.apply_credit(word)

    def accepts(self, fields):
        return (fields["crc_ok"]
                and fields["mode"] == self.mode
                and fields["epoch"] == self.epoch
                and fields["group"] < group_count(self.mode, self.num_ports))

    def apply_credit(self, word):
        fields = decode_credit(word)
        if not self.accepts(fields):
            self.words_ignored += 1
            return False
        self.words_accepted += 1
        if fields["reserved"]:
            self.errors.append(f"port {self.port}: credit word {word:#018x} has reserved bits set")

        # Take the first counts of a group after a reconfigure as its base
        if fields["group"] in self.unbased:
            self.unbased.discard(fields["group"])
            for (col, cls), count in zip(group_slots(self.mode, fields["group"]), fields["counts"]):
                if cls < self.classes:
                    self.saved[col][cls] = count
            self.blocked = False
            return True
        for (col, cls), count in zip(group_slots(self.mode, fields["group"]), fields["counts"]):
            if cls >= self.classes:
                continue
            delta = (count - self.saved[col][cls]) % COUNT_MOD
            if delta == 0:
                continue
            queue = self.sizes[col][cls]
            if delta > len(queue):
                self.errors.append(
                    f"port {self.port}: count {count} for column {col} class {cls} is {delta} "
                    f"ahead of saved {self.saved[col][cls]}, only {len(queue)} packets outstanding")
                delta = len(queue)
            for _ in range(delta):
                self.free[col][cls] += queue.popleft()
            self.saved[col][cls] = count
            self.counts_applied += delta
            self.blocked = False
        return True

    def settled(self):
        for col in range(self.num_ports):
            for cls in range(self.classes):
                if self.free[col][cls] != self.region_sizes[cls] or self.sizes[col][cls]:
                    return False
        return True

    def shortfall(self):
        missing = []
        for col in range(self.num_ports):
            for cls in range(self.classes):
                if self.free[col][cls] != self.region_sizes[cls]:
                    missing.append(f"col {col} class {cls}: free {self.free[col][cls]} "
                                   f"of {self.region_sizes[cls]}, {len(self.sizes[col][cls])} packets")
        return missing
