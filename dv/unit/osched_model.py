# Output scheduler reference model and crosspoint stand-ins

from collections import deque

from unit_defs import D

CLASSES = D["CLASSES"]
WIN_DEPTH = D["WIN_DEPTH"]
TAG_MOD = 1 << D["TAG_W"]
EG_DEPTH = D["EG_FIFO_DEPTH"]
OP_READ = D["OP_READ"]
OP_DISCARD = D["OP_DISCARD"]
DISC_MARKED = D["DISC_MARKED"]
DISC_ERRORED = D["DISC_ERRORED"]
DISC_DISABLED = D["DISC_DISABLED"]
DISC_DRAIN = D["DISC_DRAIN"]
DISC_TIMEOUT = D["DISC_TIMEOUT"]

# Core cycles without egress credit before a disabled port is taken as stuck
STUCK_CYCLES = 1024
# Cycles from an enable change to the scheduler's packet boundary
ENABLE_SLACK = 2

# Cycles from a column command to the crosspoint's next push on its credit
XP_PUSH_LOOP = 4
# Cycles from a complete last word to its descriptor push
XP_DESC_DELAY = 2
# Cycles from a push to its entry being visible to the class pick
PRIORITY_SLACK = 4

# Lanes of a gang
LANES = 4


def gang_words(units):
    """Return the words of a packet of the given 4-byte units."""
    return (units * 4 + 31) // 32


def gang_beats(words):
    return (words + LANES - 1) // LANES


def pad_lanes(units):
    """Return the mask of lanes that carry a pad in the last beat of an output gang."""
    last = (gang_words(units) - 1) % LANES
    return sum(1 << lane for lane in range(LANES) if lane > last)


class OsPacket:
    def __init__(self, row, cls, tag, declared, units, mark, count):
        self.row = row
        self.cls = cls
        self.tag = tag
        self.declared = declared
        self.units = units
        self.mark = mark
        self.errored = 0
        self.count = count
        self.written = 0
        self.complete_cycle = None
        self.push_cycle = None
        self.push_complete = None
        self.shown = []
        self.final = None
        self.read_next = 0
        self.started = None
        self.later_starts = 0
        self.done_seen = None

    def show(self, cycle, words):
        while len(self.shown) < words:
            self.shown.append(cycle)

    def closed(self, cycle):
        if self.done_seen is None:
            self.done_seen = cycle

    def __repr__(self):
        return (
            f"packet(row={self.row} class={self.cls} tag={self.tag} words={self.count}/"
            f"{self.declared} units={self.units} mark={self.mark})"
        )


class RowStub:
    """One crosspoint of the column: writes packets, pushes them, exports progress."""

    def __init__(self, row, rng, ct_enable=0, threshold=1, p_gap=0.0, step_words=1):
        self.row = row
        self.rng = rng
        self.ct_enable = ct_enable
        self.threshold = threshold
        self.p_gap = p_gap
        # An input gang's leader in a port column counts packet words, and a
        # beat writes four of them at once
        self.step_words = step_words
        self.reset()

    def reset(self):
        self.credits = [WIN_DEPTH] * CLASSES
        self.returns = deque()
        self.unpushed = [deque() for _ in range(CLASSES)]
        self.incoming = deque()
        self.writing = None
        self.next_tag = 0
        self.export = (0, 0, 0, 0, 0)
        self.export_next = (0, 0, 0, 0, 0)
        self.last_done = None

    def offer(self, cls, declared, units, mark, count=None, errored=0):
        count = declared if count is None else count
        self.incoming.append((cls, declared, units, mark, count, errored))

    def backlog(self, cls):
        waiting = sum(1 for item in self.incoming if item[0] == cls)
        return waiting + len(self.unpushed[cls])

    def credit_back(self, cycle, cls):
        self.returns.append((cycle + XP_PUSH_LOOP, cls))

    def step(self, cycle):
        """Advance one cycle and return the push of this cycle or None."""
        self.export = self.export_next
        open_valid, open_tag, open_words, done_tag, done_words = self.export
        if self.writing is not None and open_valid and open_tag == self.writing.tag:
            self.writing.show(cycle, open_words)
        if self.last_done is not None and done_words and done_tag == self.last_done.tag:
            self.last_done.show(cycle, done_words)
            self.last_done.closed(cycle)

        while self.returns and self.returns[0][0] <= cycle:
            self.credits[self.returns.popleft()[1]] += 1

        push = self.pick_push(cycle)

        if self.writing is None and self.incoming:
            cls, declared, units, mark, count, errored = self.incoming.popleft()
            self.writing = OsPacket(self.row, cls, self.next_tag, declared, units, mark, count)
            self.writing.errored = errored
            self.next_tag = (self.next_tag + 1) % TAG_MOD
            self.unpushed[cls].append(self.writing)
        packet = self.writing
        if packet is not None and (packet.written == 0 or self.rng.random() >= self.p_gap):
            packet.written = min(packet.count, packet.written + self.step_words)
            if packet.written == packet.count:
                packet.complete_cycle = cycle
                packet.final = packet.count
                self.last_done = packet
                self.writing = None

        if self.writing is not None:
            self.export_next = (1, self.writing.tag, self.writing.written) + self.export_next[3:]
        else:
            self.export_next = (0, self.export_next[1], 0) + self.export_next[3:]
        if self.last_done is not None:
            self.export_next = self.export_next[:3] + (self.last_done.tag, self.last_done.final)
        return push

    def pick_push(self, cycle):
        for cls in range(CLASSES):
            if self.credits[cls] == 0 or not self.unpushed[cls]:
                continue
            packet = self.unpushed[cls][0]
            complete = packet.complete_cycle is not None
            if complete and packet.complete_cycle <= cycle - XP_DESC_DELAY:
                push_complete = 1
            elif (
                self.ct_enable
                and not complete
                and not packet.mark
                and packet.written >= self.threshold
            ):
                push_complete = 0
            else:
                continue
            self.unpushed[cls].popleft()
            self.credits[cls] -= 1
            packet.push_cycle = cycle
            packet.push_complete = push_complete
            if push_complete:
                packet.show(cycle, packet.count)
                packet.closed(cycle)
            return packet
        return None


class OschedChecker:
    """Checks the command stream of the column against the pushed packets."""

    def __init__(self, bench, rows, row_gang=(), col_gang=False, col_lane=0):
        self.bench = bench
        self.rows = rows
        # Rows of active input gangs, and the role of the column
        self.row_gang = set(row_gang)
        self.col_gang = col_gang
        self.col_lane = col_lane
        self.lane_returned = [0] * LANES
        self.queues = {(row, cls): deque() for row in range(rows) for cls in range(CLASSES)}
        self.current = None
        self.reads = 0
        self.returned_before = 0
        self.waiting_class0 = []
        self.starts = [0] * rows
        self.units_served = [0] * CLASSES
        self.packets_done = 0
        self.discards = 0
        self.commands = 0
        self.incomplete = 0
        self.incomplete_rows = {}
        self.fairness = False
        self.rotation = None
        self.last_row = None
        self.class_rotation = None
        self.last_class = None
        self.row_discard = set()
        self.disabled_since = None
        self.timeouts = {}
        self.reasons = {}
        self.dropped = 0
        self.first_drop = None
        self.row_discard_cycle = 0
        self.fillers_owed = 0
        self.fillers = 0

    def error(self, text):
        self.bench.error(text)

    def pushed(self, packet):
        self.incomplete += 0 if packet.push_complete else 1
        if not packet.push_complete:
            self.incomplete_rows[packet.row] = self.incomplete_rows.get(packet.row, 0) + 1
        self.queues[(packet.row, packet.cls)].append(packet)
        if packet.cls == 0 and not packet.mark:
            self.waiting_class0.append(packet)

    def credits_returned(self, count, lanes=(0, 0, 0)):
        self.returned_before += count
        self.lane_returned[0] += count
        for lane, returned in enumerate(lanes, 1):
            self.lane_returned[lane] += returned

    def gang_leader(self):
        return self.col_gang and self.col_lane == 0

    def set_row(self, row):
        """Tell whether a row reads as one row of an input gang's set in this column."""
        return row in self.row_gang and not self.col_gang

    def packet_row(self, row):
        return row - row % LANES if self.set_row(row) else row

    def set_mask(self, lead):
        if self.set_row(lead):
            return ((1 << LANES) - 1) << lead
        return 1 << lead

    def lane_room(self, lane):
        """Return the free entries of a lane's egress FIFO as the scheduler counts them."""
        return EG_DEPTH + self.lane_returned[lane] - self.reads

    def share(self, packet):
        """Return the words of a packet known to the scheduler when it may start it."""
        words = packet.count if packet.push_complete else packet.declared
        if packet.final is not None:
            words = min(words, packet.final)
        return words

    def waiting_shares(self):
        """Return the shares of the first unmarked packet of every queue."""
        shares = []
        for queue in self.queues.values():
            for packet in queue:
                if not packet.mark:
                    shares.append(self.share(packet))
                    break
        return shares

    def check_share(self, packet):
        """Check that every lane of an output gang has room for the packet's whole share."""
        share = self.share(packet)
        for lane in range(LANES):
            room = self.lane_room(lane)
            if room < share:
                self.error(
                    f"{packet} started with room for {room} beats on lane {lane}, "
                    f"its share is {share}"
                )

    def charge_read(self, what):
        """Count one word into every lane's egress FIFO and check each lane's credit."""
        self.reads += 1
        if self.reads > EG_DEPTH + self.returned_before:
            self.error(
                f"{what} with no egress credit: {self.reads} reads, "
                f"{self.returned_before} credits returned"
            )
        if self.gang_leader():
            for lane in range(1, LANES):
                if self.reads > EG_DEPTH + self.lane_returned[lane]:
                    self.error(
                        f"{what} with no credit on lane {lane}: {self.reads} beats, "
                        f"{self.lane_returned[lane]} credits returned"
                    )

    def pending(self):
        return sum(len(queue) for queue in self.queues.values())

    def discard_reason(self, cycle, packet):
        """Return the first reason that allows a discard of the packet, or None."""
        if packet.mark:
            return DISC_ERRORED if packet.errored else DISC_MARKED
        if self.disabled_since is not None and self.disabled_since < cycle:
            return DISC_DISABLED
        if packet.row in self.row_discard:
            return DISC_DRAIN
        if self.timeouts.get((packet.row, packet.cls)) == packet.tag:
            return DISC_TIMEOUT
        return None

    def filler(self, cycle):
        if self.gang_leader():
            self.error("filler from an output gang, where stuck egress cannot arise")
        if not self.fillers_owed:
            self.error("filler with no packet ended under the stuck-egress rule")
            return
        self.fillers_owed -= 1
        self.fillers += 1
        self.charge_read("filler")

    def command(
        self, cycle, sel, op, cls, first, last, words, meta, discard_event, reason=None, gang=None
    ):
        meta_valid, meta_first, meta_last, meta_row, meta_class = meta[:5]
        drop, filler = meta[5:] if len(meta) > 5 else (0, 0)
        free_sel, lane_pad, row_gang = gang if gang is not None else (None, 0, 0)
        if self.col_gang and self.col_lane != 0 and (sel or meta_valid or discard_event):
            self.error(f"command sel={sel:#x} from a gang member column")
        if sel == 0:
            if meta_valid and filler and not drop:
                self.filler(cycle)
            elif meta_valid or discard_event:
                self.error(f"meta valid {meta_valid} or discard event {discard_event} with no command")
            if free_sel or lane_pad:
                self.error(f"free select {free_sel:#x} or pad lanes {lane_pad:#x} with no command")
            return None
        if filler:
            self.error("filler flag on a crosspoint command")
        if sel & (sel - 1):
            self.error(f"command select {sel:#x} is not one-hot")
            return None
        read_row = sel.bit_length() - 1
        row = self.packet_row(read_row)
        self.commands += 1
        queue = self.queues[(row, cls)]
        seen = f"row {read_row} class {cls} op {op} first {first} last {last} words {words}"
        if not queue:
            self.error(f"command with nothing pushed: {seen}")
            return None
        packet = queue[0]
        ending = op == OP_DISCARD or last
        expected_free = self.set_mask(row) if ending else 0
        if free_sel is not None and free_sel != expected_free:
            self.error(f"free select {free_sel:#x} on {seen}, expected {expected_free:#x}")
        if gang is not None and row_gang != int(row in self.row_gang):
            self.error(f"row gang flag {row_gang} on {seen}")
        if packet.push_cycle >= cycle:
            self.error(f"command in the cycle of its push: {seen}")
        if op == OP_DISCARD:
            if read_row != row:
                self.error(f"discard of {packet} names row {read_row}, not its leader")
            if lane_pad:
                self.error(f"pad lanes {lane_pad:#x} on a discard")
            if not discard_event:
                self.error(f"discard without m_evt_discard: {seen}")
            if meta_valid:
                self.error(f"meta valid on a discard: {seen}")
            expected = self.discard_reason(cycle, packet)
            if expected is None:
                self.error(f"discard of {packet} with no reason")
            elif reason is not None and reason != expected:
                self.error(f"discard of {packet} with reason {reason}, expected {expected}")
            self.reasons[reason] = self.reasons.get(reason, 0) + 1
            if packet.complete_cycle is None or packet.complete_cycle >= cycle:
                self.error(f"discard of {packet} before it was complete")
            if packet.read_next:
                self.error(f"discard of {packet} after {packet.read_next} reads")
            if words != packet.count:
                self.error(f"discard of {packet} with {words} words")
            queue.popleft()
            self.discards += 1
            if packet in self.waiting_class0:
                self.waiting_class0.remove(packet)
            return packet
        if (drop or filler) and self.gang_leader():
            self.error(f"stuck-egress drop on {seen} of an output gang")
        if discard_event and not (drop and last):
            self.error(f"discard event on a read: {seen}")
        if drop and last and not discard_event:
            self.error(f"stuck packet {packet} ended without a discard event")
        if drop and last and reason is not None and reason != DISC_DISABLED:
            self.error(f"stuck packet {packet} discarded with reason {reason}")
        if drop and packet.read_next == 0:
            self.error(f"first word of {packet} dropped")
        if drop and self.disabled_since is None:
            self.error(f"word {packet.read_next} of {packet} dropped with the output enabled")
        if (
            packet.read_next == 0
            and self.disabled_since is not None
            and self.disabled_since + ENABLE_SLACK < cycle
        ):
            self.error(f"{packet} started on a disabled output")
        if (
            packet.read_next == 0
            and packet.row in self.row_discard
            and self.row_discard_cycle + ENABLE_SLACK < cycle
        ):
            self.error(f"{packet} started in a row that discards")
        if packet.mark:
            self.error(f"read of marked {packet}: {seen}")
        if self.current is not None and self.current is not packet:
            self.error(f"read of {packet} inside {self.current}")
        index = packet.read_next
        final = packet.final if packet.final is not None else packet.declared
        expected_last = int(index == final - 1)
        expected_row = row + index % LANES if self.set_row(row) else row
        if read_row != expected_row:
            self.error(f"word {index} of {packet} read from row {read_row}, expected {expected_row}")
        expected_pad = pad_lanes(packet.units) if self.gang_leader() and expected_last else 0
        if gang is not None and lane_pad != expected_pad:
            self.error(f"pad lanes {lane_pad:#x} on word {index} of {packet}, expected {expected_pad:#x}")
        if (
            index == 0
            and self.gang_leader()
            and row not in self.row_gang
            and (packet.done_seen is None or packet.done_seen >= cycle)
        ):
            self.error(f"port row {packet} read into an output gang before it was complete")
        if index >= len(packet.shown) or packet.shown[index] > cycle - 1:
            self.error(f"read of word {index} of {packet} before the crosspoint showed it written")
        if first != int(index == 0) or last != expected_last:
            self.error(
                f"read {seen} of word {index} of {packet}: expected first {int(index == 0)} "
                f"last {expected_last}"
            )
        if (meta_valid, meta_first, meta_last, meta_row, meta_class) != (1, first, last, read_row, cls):
            self.error(f"meta {meta} does not match {seen}")
        if drop:
            self.dropped += 1
            if self.first_drop is None:
                self.first_drop = cycle
            packet.read_next += 1
            self.current = packet
            if expected_last:
                queue.popleft()
                self.current = None
                self.fillers_owed += 1
                self.reasons[DISC_DISABLED] = self.reasons.get(DISC_DISABLED, 0) + 1
                return packet
            return None
        if index == 0 and self.gang_leader():
            self.check_share(packet)
        self.charge_read("read")
        if index == 0:
            self.start(cycle, packet)
        packet.read_next += 1
        self.current = packet
        if expected_last:
            queue.popleft()
            self.current = None
            self.packets_done += 1
            self.units_served[cls] += packet.units
            return packet
        return None

    def start(self, cycle, packet):
        packet.started = cycle
        self.starts[packet.row] += 1
        if packet.cls == 0:
            if packet in self.waiting_class0:
                self.waiting_class0.remove(packet)
        else:
            for waiting in self.waiting_class0:
                # A packet of a drained output or row waits to be discarded
                if self.disabled_since is not None or waiting.row in self.row_discard:
                    continue
                if waiting.push_cycle <= cycle - PRIORITY_SLACK:
                    waiting.later_starts += 1
                    if waiting.later_starts == 2:
                        self.error(
                            f"{packet} started while class 0 {waiting} waited since "
                            f"cycle {waiting.push_cycle}"
                        )
        if self.rotation is not None and self.last_row is not None:
            later = [row for row in self.rotation if row > self.last_row]
            expected = later[0] if later else self.rotation[0]
            if packet.row != expected:
                self.error(f"row {packet.row} served after row {self.last_row}, expected {expected}")
        self.last_row = packet.row
        if self.class_rotation is not None and self.last_class is not None:
            later = [cls for cls in self.class_rotation if cls > self.last_class]
            expected = later[0] if later else self.class_rotation[0]
            if packet.cls != expected:
                self.error(f"class {packet.cls} served after class {self.last_class}, expected {expected}")
        self.last_class = packet.cls
        if self.fairness:
            spread = max(self.starts) - min(self.starts)
            if spread > 1:
                self.error(f"round robin spread {spread} packets over rows: {self.starts}")
