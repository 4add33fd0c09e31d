# Crosspoint reference model

from collections import deque

from unit_defs import D, side_word

CLASSES = D["CLASSES"]
WIN_DEPTH = D["WIN_DEPTH"]
TAG_MOD = 1 << D["TAG_W"]
RD_LAT = D["XP_RD_LAT"]
CODE_W = D["CODE_W"]
AGED_BIT = CODE_W + D["SIDE_AGED"]
CONGESTED_BIT = CODE_W + D["SIDE_CONGESTED"]
# Sixteenths of a region that a marking threshold counts in
MARK_SCALE = 16
# Age ticks a packet must be held across before its first word reads as aged
AGED_TICKS = 2

# Cycles a ready class 0 packet may wait behind a push of a later class
PRIORITY_SLACK = 6
# Cycles from an ending command to its departure pulse
DEPARTURE_SLACK = 4
# Cycles from a rejected first word to the violation pulse
VIOLATION_SLACK = 4
# Cycles from a completed last word to the export showing it
EXPORT_SLACK = 3
# Core cycles per head-of-line tick
TICK = D["TIMEOUT_TICK"]
# Cycles a timeout request may lag the head it names or the age limit
TIMEOUT_SLACK = 4


class XpPacket:
    def __init__(self, tag, cls, declared, units, mark, stamp, cycle, stamped=0):
        self.tag = tag
        self.cls = cls
        self.declared = declared
        self.units_declared = units
        self.mark = mark
        self.stamp = stamp
        self.stamped = stamped
        self.ticks = 0
        self.open_cycle = cycle
        self.words = []
        self.write_cycles = []
        self.complete_cycle = None
        self.error = 0
        self.pushed = False
        self.push_cycle = None
        self.push_complete = None
        self.read_count = 0
        self.head_cycle = None
        self.command_cycle = None
        self.timeout_cycle = None
        self.timeout_missed = False
        self.slice = False
        self.role = 0
        self.packet_words = declared

    @property
    def written(self):
        return len(self.words)

    @property
    def complete(self):
        return self.complete_cycle is not None

    @property
    def final_units(self):
        if self.slice or self.written == self.declared:
            return self.units_declared
        return self.written * 8

    def written_by(self, cycle):
        return sum(1 for written_cycle in self.write_cycles if written_cycle <= cycle)

    @property
    def all_read(self):
        return self.complete and self.read_count == self.written

    def __repr__(self):
        return (
            f"packet(tag={self.tag} class={self.cls} words={self.written}/{self.declared} "
            f"units={self.units_declared} mark={self.mark} error={self.error})"
        )


class XpClass:
    def __init__(self):
        self.used = 0
        self.packets = deque()
        self.outstanding = 0
        self.pushed = 0
        self.end_cycles = deque()
        self.ended_before = 0


class XpointModel:
    """Transaction model of one crosspoint, advanced once per core cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.bases = [0] * CLASSES
        self.sizes = [D["XP_DEPTH"], 0, 0, 0]
        self.ct_enable = 0
        self.ct_threshold = 1
        self.hol_timeout = 0
        self.mark_enable = 0
        self.mark_thresholds = [0] * CLASSES
        self.set_gang(False, 0, False, 0)
        self.reset()

    def set_gang(self, row_gang, row_lane, col_gang, col_lane):
        """Take the crosspoint's place in a gang set."""
        self.row_gang = bool(row_gang)
        self.col_gang = bool(col_gang)
        self.slice = self.row_gang or self.col_gang
        self.leader = (not row_gang or row_lane == 0) and (not col_gang or col_lane == 0)
        # A port column reads an input gang's packet word by word
        self.packet_export = self.row_gang and not self.col_gang
        # A port sending to a gang is stored whole before it is read
        self.port_to_gang = self.col_gang and not self.row_gang
        # The export of a packet closed in the old role is not checked
        self.last_complete = None
        self.role = getattr(self, "role", 0) + 1

    def shown_words(self, packet, written):
        """Written words as the progress export counts them."""
        if self.packet_export:
            return min(packet.packet_words, 4 * written)
        return written

    def done_words(self, packet):
        return packet.packet_words if self.packet_export else packet.written

    def push_words(self, packet):
        if not self.slice:
            return packet.written
        return packet.declared if self.col_gang else packet.packet_words

    def reset(self):
        self.classes = [XpClass() for _ in range(CLASSES)]
        self.next_tag = 0
        self.open = None
        self.dropping = False
        self.expect_rd = {}
        self.expect_dep = deque()
        self.expect_viol = deque()
        self.accepted = deque(maxlen=64)
        self.last_complete = None
        self.pushes = 0
        self.departures = 0
        self.violations = 0
        self.refusals = 0
        self.timeouts = []
        self.last_heads = deque()
        self.aged_reads = 0
        self.first_reads = 0
        self.last_write = None
        self.marks = []
        self.mark_due = {}
        # Read data cycles whose congested bit may follow either setting, and what it showed
        self.mark_either = set()
        self.mark_seen = []

    # Age tick, taken before the row word and the command of its cycle
    def age_tick(self):
        """Count one more tick for every packet held, the open one included.

        A packet taken in the cycle of the tick is not held at it, and one freed by a command
        in that cycle still is.
        """
        for state in self.classes:
            for packet in state.packets:
                packet.ticks += 1

    def first_read(self, cycle, packet, word):
        """The read data of a first word, with the leader's aged and congested side bits."""
        self.first_reads += 1
        if self.leader and packet.ticks >= AGED_TICKS:
            self.aged_reads += 1
            word |= 1 << AGED_BIT
        if self.leader and self.mark_decision(cycle, packet):
            word |= 1 << CONGESTED_BIT
        return word

    def held_words(self, cycle, cls):
        """Words of a class held at a command: written in earlier cycles, less those freed."""
        held = self.classes[cls].used
        if self.last_write == (cycle, cls):
            held -= 1
        return held

    def mark_decision(self, cycle, packet):
        """Mark when marking is on and 16 H reaches the class threshold times its region."""
        held = self.held_words(cycle, packet.cls)
        size = self.sizes[packet.cls]
        threshold = self.mark_thresholds[packet.cls]
        marked = bool(self.mark_enable) and MARK_SCALE * held >= threshold * size
        decision = (cycle, packet.cls, held, size, threshold, marked)
        self.marks.append(decision)
        self.mark_due[cycle + RD_LAT] = decision
        return marked

    def error(self, text):
        self.bench.error(text)

    # Row bus word
    def row_word(self, cycle, first, last, code, cls, words, units, mark, error, stamp,
                 stamped=0):
        if first:
            if self.open is not None:
                self.error(f"first word while {self.open} is open (stimulus)")
            state = self.classes[cls]
            if words > self.sizes[cls] - state.used:
                self.expect_viol.append(cycle)
                self.dropping = not last
                return None
            self.dropping = False
            packet = XpPacket(self.next_tag, cls, words, units, mark, stamp, cycle, stamped)
            packet.role = self.role
            self.next_tag = (self.next_tag + 1) % TAG_MOD
            if not state.packets:
                packet.head_cycle = cycle
            state.packets.append(packet)
            self.accepted.append(packet)
            self.open = packet
        elif self.dropping:
            self.dropping = not last
            return None
        packet = self.open
        if packet is None:
            return None
        index = packet.written
        side = side_word(packet.stamp, index == 0, last, error, packet.stamped)
        packet.words.append((side << CODE_W) | code)
        packet.write_cycles.append(cycle)
        self.classes[packet.cls].used += 1
        self.last_write = (cycle, packet.cls)
        if last:
            packet.error = error
            packet.complete_cycle = cycle
            self.last_complete = packet
            self.open = None
        return packet

    # Row bus word in slice mode
    def slice_word(self, cycle, selected, beat_first, beat_last, row_last, code, cls, beats,
                   units, mark, error, stamp, stamped=0):
        """One row bus word, taken or not, while the crosspoint holds slices."""
        # A gang row closes a slice on its last beat, a port row on its last word
        end = (selected and beat_last) if self.row_gang else row_last
        if selected and beat_first:
            if self.open is not None:
                self.error(f"slice start while {self.open} is open (stimulus)")
            state = self.classes[cls]
            if beats > self.sizes[cls] - state.used:
                self.refusals += 1
                if self.leader:
                    self.expect_viol.append(cycle)
                return None
            packet = XpPacket(self.next_tag, cls, beats, units, mark, stamp, cycle, stamped)
            packet.slice = True
            packet.role = self.role
            packet.packet_words = (units + 7) // 8
            self.next_tag = (self.next_tag + 1) % TAG_MOD
            if not state.packets:
                packet.head_cycle = cycle
            state.packets.append(packet)
            self.accepted.append(packet)
            self.open = packet
        packet = self.open
        if packet is None:
            return None
        if selected:
            index = packet.written
            side = side_word(packet.stamp, index == 0, end, error, packet.stamped)
            packet.words.append((side << CODE_W) | code)
            packet.write_cycles.append(cycle)
            self.classes[packet.cls].used += 1
            self.last_write = (cycle, packet.cls)
        if end:
            if packet.written != packet.declared:
                self.error(
                    f"slice closed with {packet.written} of {packet.declared} words (stimulus)"
                )
            packet.error = error
            packet.complete_cycle = cycle
            self.last_complete = packet
            self.open = None
        return packet

    # Column command
    def command(self, cycle, op, cls, first, last, words, valid=1, free=None):
        if free is None:
            free = valid and (last or op == D["OP_DISCARD"])
        if self.slice:
            self.slice_command(cycle, op, cls, valid, free)
            return
        state = self.classes[cls]
        if not state.packets or not state.packets[0].pushed:
            self.error(f"command to class {cls} with no pushed packet (stimulus)")
            return
        packet = state.packets[0]
        if packet.command_cycle is None:
            packet.command_cycle = cycle
        if op == D["OP_READ"]:
            index = packet.read_count
            if index >= packet.written_by(cycle - 1):
                self.error(f"read of unwritten word {index} of {packet} (stimulus)")
                return
            word = packet.words[index]
            if index == 0:
                word = self.first_read(cycle, packet, word)
            self.expect_rd[cycle + RD_LAT] = word
            packet.read_count += 1
            state.used -= 1
            if last:
                self._free(cycle, state, packet)
        else:
            state.used -= words
            self._free(cycle, state, packet)

    def slice_command(self, cycle, op, cls, valid, free):
        """A read reads the head slice's next word, a free frees what is left of it."""
        state = self.classes[cls]
        if not state.packets:
            self.error(f"slice command to class {cls} holding nothing (stimulus)")
            return
        packet = state.packets[0]
        if self.leader and not packet.pushed:
            self.error(f"command to class {cls} with no pushed packet (stimulus)")
            return
        if valid and packet.command_cycle is None:
            packet.command_cycle = cycle
        if valid and op == D["OP_READ"]:
            index = packet.read_count
            if index >= packet.written_by(cycle - 1):
                self.error(f"read of unwritten word {index} of {packet} (stimulus)")
                return
            word = packet.words[index]
            if index == 0:
                word = self.first_read(cycle, packet, word)
            self.expect_rd[cycle + RD_LAT] = word
            packet.read_count += 1
            state.used -= 1
        if free:
            if not packet.complete:
                self.error(f"free of an incomplete {packet} (stimulus)")
            state.used -= packet.written - packet.read_count
            packet.read_count = packet.written
            self._free(cycle, state, packet)

    def _free(self, cycle, state, packet):
        state.packets.popleft()
        self.last_heads.append((cycle, packet))
        if state.packets:
            state.packets[0].head_cycle = cycle
        if not self.leader:
            self.expect_dep.append((packet.cls, cycle, packet))
            return
        state.outstanding -= 1
        state.end_cycles.append(cycle)
        self.expect_dep.append((packet.cls, cycle, packet))

    # Push from the crosspoint
    def push(self, cycle, cls, tag, words, units, mark, complete):
        state = self.classes[cls]
        candidates = [packet for packet in state.packets if not packet.pushed]
        if not self.leader:
            self.error(f"push class {cls} tag {tag} from a member crosspoint")
            return None
        if not candidates:
            self.error(f"push class {cls} tag {tag} with nothing to push")
            return None
        packet = candidates[0]
        seen = f"tag={tag} words={words} units={units} mark={mark} complete={complete}"
        if tag != packet.tag:
            self.error(f"push class {cls}: expected tag {packet.tag}, seen {seen} for {packet}")
        if complete:
            if not packet.complete or packet.complete_cycle >= cycle:
                self.error(f"complete push of an incomplete {packet}: {seen}")
            else:
                expected = (self.push_words(packet), packet.final_units, packet.error | packet.mark)
                if (words, units, mark) != expected:
                    self.error(
                        f"push class {cls}: expected words/units/mark {expected}, seen {seen}"
                    )
        else:
            if not self.ct_enable:
                self.error(f"incomplete push with cut-through off: {seen} for {packet}")
            if packet.mark:
                self.error(f"incomplete push of a marked {packet}")
            if self.port_to_gang:
                self.error(f"incomplete push of {packet} from a port to a gang")
            shown = self.shown_words(packet, packet.written_by(cycle))
            if shown < self.ct_threshold:
                self.error(
                    f"incomplete push of {packet} with {shown} words "
                    f"written, threshold {self.ct_threshold}"
                )
            if packet.complete and packet.complete_cycle < cycle - EXPORT_SLACK:
                self.error(f"incomplete push of {packet} completed at {packet.complete_cycle}")
            declared = packet.packet_words if self.packet_export else packet.declared
            expected = (declared, packet.units_declared, 0)
            if (words, units, mark) != expected:
                self.error(f"cut-through push class {cls}: expected {expected}, seen {seen}")
        if state.outstanding >= WIN_DEPTH:
            self.error(f"push class {cls} with no window credit ({state.outstanding} out)")
        for other in range(cls):
            self.check_priority(cycle, other, cls)
        packet.pushed = True
        packet.push_cycle = cycle
        packet.push_complete = complete
        state.outstanding += 1
        state.pushed += 1
        self.pushes += 1
        return packet

    def check_priority(self, cycle, other, cls):
        state = self.classes[other]
        horizon = cycle - PRIORITY_SLACK
        while state.end_cycles and state.end_cycles[0] <= horizon:
            state.end_cycles.popleft()
            state.ended_before += 1
        if state.pushed - state.ended_before >= WIN_DEPTH:
            return
        waiting = [packet for packet in state.packets if not packet.pushed]
        if not waiting or not waiting[0].complete or waiting[0].complete_cycle > horizon:
            return
        self.error(
            f"class {cls} pushed while class {other} {waiting[0]} waited with credit since "
            f"cycle {horizon} or earlier"
        )

    # Per-cycle output checks
    def check_read(self, cycle, valid, data):
        expected = self.expect_rd.pop(cycle, None)
        decision = self.mark_due.pop(cycle, None)
        if cycle in self.mark_either and expected is not None and valid:
            self.mark_either.discard(cycle)
            self.mark_seen.append((cycle, (data >> CONGESTED_BIT) & 1))
            expected = (expected & ~(1 << CONGESTED_BIT)) | (data & (1 << CONGESTED_BIT))
        if expected is None:
            if valid or data:
                self.error(f"read data valid={valid} data={data:#x} with no read due")
        elif valid and (data ^ expected) == 1 << CONGESTED_BIT and decision is not None:
            cycle_read, cls, held, size, threshold, marked = decision
            self.error(
                f"congested side bit {int(not marked)}, expected {int(marked)} for the class "
                f"{cls} first word read at cycle {cycle_read} with H={held}, Z={size}, "
                f"threshold {threshold}, marking {'on' if self.mark_enable else 'off'}"
            )
        elif valid and (data ^ expected) == 1 << CONGESTED_BIT:
            self.error("congested side bit set on a word that is no leader's first word")
        elif not valid or data != expected:
            self.error(f"read data: expected {expected:#x}, seen valid={valid} data={data:#x}")

    def check_departure(self, cycle, valid, cls):
        if valid:
            if not self.expect_dep:
                self.error(f"departure class {cls} with no ending command")
            else:
                expected_cls, command_cycle, packet = self.expect_dep.popleft()
                if cls != expected_cls:
                    self.error(f"departure class {cls}, expected {expected_cls} for {packet}")
                self.departures += 1
        if self.expect_dep and self.expect_dep[0][1] < cycle - DEPARTURE_SLACK:
            expected_cls, command_cycle, packet = self.expect_dep.popleft()
            self.error(f"no departure for ending command at {command_cycle} on {packet}")

    def check_violation(self, cycle, pulse):
        if pulse:
            if not self.expect_viol:
                self.error("credit violation pulse with no rejected packet")
            else:
                self.expect_viol.popleft()
                self.violations += 1
        if self.expect_viol and self.expect_viol[0] < cycle - VIOLATION_SLACK:
            self.error(f"no credit violation pulse for the first word at {self.expect_viol[0]}")
            self.expect_viol.popleft()

    def check_export(self, cycle, open_valid, open_tag, open_words, done_tag, done_words):
        if not self.leader:
            if open_valid or open_words or done_words:
                self.error(
                    f"member export open valid/words ({open_valid}, {open_words}), "
                    f"done words {done_words}"
                )
            return
        if open_valid:
            owners = [
                packet
                for packet in self.accepted
                if packet.tag == open_tag
                and packet.open_cycle <= cycle - 1
                and (not packet.complete or packet.complete_cycle >= cycle - EXPORT_SLACK)
            ]
            if not owners:
                self.error(f"export names open tag {open_tag}, which is not open")
            elif open_words > self.shown_words(owners[-1], owners[-1].written_by(cycle - 1)):
                self.error(
                    f"export shows {open_words} words of {owners[-1]}, "
                    f"written {owners[-1].written_by(cycle - 1)}"
                )
        # A done record left from the old role names no packet of this one
        if done_words and self.last_complete is not None:
            owners = [
                packet
                for packet in self.accepted
                if packet.tag == done_tag
                and packet.complete
                and packet.complete_cycle <= cycle - 1
            ]
            if not owners:
                self.error(f"export names done tag {done_tag}, which is not complete")
            elif owners[-1].role != self.role:
                pass
            elif done_words != self.done_words(owners[-1]):
                self.error(
                    f"export done words {done_words}, expected {self.done_words(owners[-1])}"
                )
        packet = self.open
        if packet is not None and packet.write_cycles[-1] <= cycle - EXPORT_SLACK:
            shown = self.shown_words(packet, packet.written)
            if (open_valid, open_tag, open_words) != (1, packet.tag, shown):
                self.error(
                    f"export open valid/tag/words ({open_valid}, {open_tag}, {open_words}), "
                    f"expected (1, {packet.tag}, {shown}) for {packet}"
                )
        last = self.last_complete
        if last is not None and last.complete_cycle <= cycle - EXPORT_SLACK:
            if (done_tag, done_words) != (last.tag, self.done_words(last)):
                self.error(
                    f"export done tag/words ({done_tag}, {done_words}), expected "
                    f"({last.tag}, {self.done_words(last)}) for {last}"
                )

    def stored(self):
        """Words held, counting the open packet and a read slice not yet freed as one."""
        held = sum(state.used for state in self.classes) + (1 if self.open else 0)
        for state in self.classes:
            if state.packets and state.packets[0].all_read:
                held += 1
        return held

    # Head-of-line timeout request
    def head_wait_start(self, packet):
        """Cycle from which a head packet counts as waiting, or None if it does not wait."""
        if not packet.complete or packet.command_cycle is not None or not packet.pushed:
            return None
        return max(packet.complete_cycle, packet.head_cycle)

    def check_timeout(self, cycle, valid_bits, tags):
        while self.last_heads and self.last_heads[0][0] < cycle - TIMEOUT_SLACK:
            self.last_heads.popleft()
        for cls in range(CLASSES):
            self.check_class_timeout(cycle, cls, (valid_bits >> cls) & 1, tags[cls])

    def check_class_timeout(self, cycle, cls, valid, tag):
        if not self.leader:
            if valid:
                self.error(f"timeout request class {cls} from a member crosspoint")
            return
        limit = self.hol_timeout
        state = self.classes[cls]
        head = state.packets[0] if state.packets else None
        if valid:
            if limit == 0:
                self.error(f"timeout request class {cls} tag {tag} with the timeout off")
                return
            recent = [packet for _, packet in self.last_heads if packet.cls == cls]
            if head is not None and head.tag == tag:
                start = self.head_wait_start(head)
                if start is None:
                    late = head.command_cycle is not None and \
                        head.command_cycle >= cycle - TIMEOUT_SLACK
                    if not late:
                        self.error(f"timeout request for {head}, which does not wait")
                elif cycle - start < (limit - 1) * TICK:
                    self.error(
                        f"timeout request for {head} after {cycle - start} cycles, "
                        f"limit {limit} ticks"
                    )
                elif head.timeout_cycle is None:
                    head.timeout_cycle = cycle
                    self.timeouts.append((cycle, cls, tag, cycle - start))
            elif not any(packet.tag == tag for packet in recent):
                self.error(f"timeout request class {cls} tag {tag}, head is {head}")
            return
        if limit == 0 or head is None:
            return
        start = self.head_wait_start(head)
        if start is None or head.timeout_missed:
            return
        due = max(start + limit * TICK, head.push_cycle) + TIMEOUT_SLACK
        if cycle > due:
            self.error(f"no timeout request for {head}, waiting since cycle {start}")
            head.timeout_missed = True

    # Clear of a stopped crosspoint
    def clear_held(self):
        """Forget every packet still held: none of them leaves or departs."""
        lost = 0
        for state in self.classes:
            for packet in state.packets:
                if packet.pushed:
                    self.error(f"pushed {packet} still held at the clear")
            lost += len(state.packets)
            state.packets.clear()
            state.used = 0
        return lost
