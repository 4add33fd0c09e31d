"""Fabric adapter model after the line-card logic of the reference switch chip.

The line-card logic follows "Design of a 32x32 Variable-Packet-Size Buffered
Crossbar Switch Chip", section Line Card Logic: VOQs, a packet-size FIFO per
flow, free space per crosspoint, and a count compared with the saved one.
"""

from collections import deque

from crc16 import crc16
from gang import LANES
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
        self.tracker = None
        self.own_setting = None
        self.now = 0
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
        return self.has_room(packet.cls, self.model.crosspoints(packet, words)[0])

    def has_room(self, cls, columns):
        return all(self.free[col][cls] >= words and self.group_of(col) not in self.unbased
                   for col, words in columns)

    def take(self, cls, columns):
        for col, words in columns:
            self.free[col][cls] -= words
            self.sizes[col][cls].append(words)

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
            if packet.mask & self.model.held_mask:
                continue
            words = self.model.charge(packet)
            if self.has_credit(packet, words):
                queue.popleft()
                self.charge(packet, words)
                return packet
        self.blocked = True
        return None

    def charge(self, packet, words):
        self.model.stamp(packet)
        packet.outcome = self.model.predict(packet)
        packet.charge = words
        if packet.outcome == DROP_PROTOCOL or words == 0:
            return
        self.take(packet.cls, self.model.crosspoints(packet, words)[0])

    def release(self, packet, columns=None):
        """Give back the charge of a packet that the switch dropped unwritten after all.

        The size taken back is any outstanding one of the same length, which is
        exact only while every packet of that crosspoint has one length.
        """
        if columns is None:
            columns = self.model.crosspoints(packet, packet.charge)[0]
        for col, words in columns:
            queue = self.sizes[col][packet.cls]
            if words not in queue:
                self.errors.append(f"port {self.port}: packet {packet.ident} released from "
                                   f"column {col}, which holds no {words}-word charge")
                continue
            queue.remove(words)
            self.free[col][packet.cls] += words
        self.blocked = False

    # Credit words enter a delay line and are applied when due
    def receive_credit(self, word, now):
        self.delay_line.append((now + self.credit_delay, word))

    def tick(self, now):
        self.now = now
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
            if self.tracker is not None:
                self.tracker.departed(self.port, col, cls, delta, self.now)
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


class SetTracker:
    """Checks that the four counts of a set advance together, from the credit words seen.

    A set is the four crosspoints that hold one packet of an input gang or of an
    output gang. Each lane's n-th departure of a set must come within `limit`
    link cycles of the other lanes' n-th departure.
    """

    def __init__(self, model, limit):
        self.model = model
        self.limit = limit
        self.times = {}
        self.worst = 0
        self.checked = 0
        self.errors = []

    def set_of(self, row, col, cls):
        """(set, lane) of a crosspoint, or None for a crosspoint between two ports."""
        row_gang = self.model.is_ganged(row)
        col_gang = self.model.is_ganged(col)
        if row_gang:
            lane = row % LANES
            if col_gang and col % LANES != lane:
                return (row - lane, col - col % LANES, cls), None
            target = col - lane if col_gang else col
            return (row - lane, target, cls), lane
        if col_gang:
            lane = col % LANES
            return (row, col - lane, cls), lane
        return None

    def departed(self, row, col, cls, count, now):
        found = self.set_of(row, col, cls)
        if found is None:
            return
        key, lane = found
        if lane is None:
            self.errors.append(f"set {key}: row {row} saw a departure in column {col}, a "
                               f"crosspoint that no packet of the set uses")
            return
        lanes = self.times.setdefault(key, [deque() for _ in range(LANES)])
        lanes[lane].extend([now] * count)
        while all(lanes):
            moments = [queue.popleft() for queue in lanes]
            spread = max(moments) - min(moments)
            self.worst = max(self.worst, spread)
            self.checked += 1
            if spread > self.limit:
                self.errors.append(f"set {key}: lane counts advanced {spread} link cycles apart "
                                   f"(at {moments}), limit {self.limit}")

    def open_sets(self):
        """Sets whose lanes have not all reported the same departures."""
        return {key: [len(queue) for queue in lanes] for key, lanes in self.times.items()
                if any(lanes)}

    def clear(self):
        self.times = {}


class GangAdapter:
    """Adapter of an input gang: one set of VOQs, four lanes of crosspoint accounting.

    Lane j is the port adapter of row 4g + j, which keeps the free space, the
    size FIFOs and the saved counts of that row and reads its credit port.
    """

    def __init__(self, group, lanes, model):
        self.group = group
        self.port = LANES * group
        self.lanes = list(lanes)
        self.model = model
        self.errors = []
        self.stopped = False
        self.skew = [0] * LANES
        self.random_skew = False
        self.voqs = {}
        self.order = deque()
        self.blocked = False
        for lane in self.lanes:
            lane.stopped = True

    @property
    def mode(self):
        return self.lanes[0].mode

    @property
    def classes(self):
        return self.lanes[0].classes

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
        return all(lane.has_room(packet.cls, columns)
                   for lane, columns in zip(self.lanes, self.model.crosspoints(packet, words)))

    # Pick the next VOQ head with credit in every crosspoint of every lane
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
            if packet.mask & self.model.held_mask:
                continue
            words = self.model.charge(packet)
            if self.has_credit(packet, words):
                queue.popleft()
                self.charge(packet, words)
                return packet

        # Wait for a count on any lane
        self.blocked = True
        for lane in self.lanes:
            lane.blocked = True
        return None

    def charge(self, packet, words):
        self.model.stamp(packet)
        packet.outcome = self.model.predict(packet)
        packet.charge = words
        if packet.outcome == DROP_PROTOCOL or words == 0:
            return
        for lane, columns in zip(self.lanes, self.model.crosspoints(packet, words)):
            lane.take(packet.cls, columns)

    def release(self, packet):
        for lane, columns in zip(self.lanes, self.model.crosspoints(packet, packet.charge)):
            lane.release(packet, columns)
        self.blocked = False

    def lane_skews(self, rng):
        if self.random_skew:
            return [rng.randint(0, 4) for _ in range(LANES)]
        return list(self.skew)

    # A credit that a lane applied may unblock the gang
    def refresh(self):
        if self.blocked and any(not lane.blocked for lane in self.lanes):
            self.blocked = False

    def settled(self):
        return all(lane.settled() for lane in self.lanes)

    def shortfall(self):
        return [f"lane {index}: {line}" for index, lane in enumerate(self.lanes)
                for line in lane.shortfall()]
