"""Statistics and interrupt reference model."""

from collections import defaultdict

from mcq_defs import D
from mcq_regs import bit_index, regs
from gang import split_packet
from model import (CREDIT_REFUSED, DRAIN_DISCARD, DROP_DISABLED, DROP_ERROR, DROP_MARKED,
                   DROP_PROTOCOL, copy_residence, gang_length_error, gang_link_loss, gap_inside)

CORE_PER_LINK = 450.0 / 390.625
STAT_BITS = (1 << D["STAT_W"]) - 1
RES_BITS = (1 << D["STAMP_W"]) - 1
CAUSES = [cause for cause in range(regs.INT_MASK.bit_length()) if (regs.INT_MASK >> cause) & 1]

# Discard reasons in the order that decides a packet discarded for several
MARKED = "marked"
ERRORED = "errored"
DISABLED = "disabled"
DRAIN = "drain"
TIMEOUT = "timeout"
REASONS = (MARKED, ERRORED, DISABLED, DRAIN, TIMEOUT)
REASON_OFFSET = {
    MARKED: regs.REG_STAT_OUT_DISC_MARKED_OFFSET,
    ERRORED: regs.REG_STAT_OUT_DISC_ERRORED_OFFSET,
    DISABLED: regs.REG_STAT_OUT_DISC_DISABLED_OFFSET,
    DRAIN: regs.REG_STAT_OUT_DISC_DRAIN_OFFSET,
    TIMEOUT: regs.REG_STAT_OUT_DISC_TIMEOUT_OFFSET,
}

# ECC event kinds, with their column counter and switch-wide counter
ECC_KINDS = {
    "data_corr": (regs.REG_STAT_ECC_DATA_CORR_OFFSET, regs.REG_ECC_CORR,
                  bit_index(regs.INT_CORRECTED)),
    "data_uncorr": (regs.REG_STAT_ECC_DATA_UNCORR_OFFSET, regs.REG_ECC_UNCORR,
                    bit_index(regs.INT_DATA_UNCORR)),
    "desc_corr": (regs.REG_STAT_ECC_DESC_CORR_OFFSET, regs.REG_ECC_CORR,
                  bit_index(regs.INT_CORRECTED)),
    "desc_uncorr": (regs.REG_STAT_ECC_DESC_UNCORR_OFFSET, regs.REG_ECC_UNCORR,
                    bit_index(regs.INT_DESC_UNCORR)),
}

# Link cycles between a packet's last word at the port and its counter or cause
SETTLE = 64


def stat_address(port, offset, cls=None):
    if cls is None:
        return regs.REG_STAT(port, offset)
    return regs.REG_STAT_CLASS(port, cls, offset)


def filler_closed(packet):
    """A packet closed by a filler word: a gap, a link reset or an input disable."""
    if packet.src_gang:
        if gang_link_loss(packet) or packet.link_lost:
            return True
        return (packet.outcome == DROP_ERROR and not gang_length_error(packet)
                and not any(any(user) for _, user in split_packet(packet)))

    # A gap among the extra words of an overlong packet comes after it was closed
    if gap_inside(packet) or packet.link_lost:
        return True
    return packet.outcome == DROP_ERROR and not any(packet.tuser) and (
        len(packet.words) == packet.declared_words)


def length_error(packet):
    if packet.src_gang:
        return gang_length_error(packet)
    return len(packet.words) != packet.declared_words


def discard_reason(packet, port):
    reasons = set()
    if packet.outcome == DROP_MARKED:
        reasons.add(MARKED)
    if packet.outcome == DROP_ERROR:
        reasons.add(ERRORED)
    if packet.outcome == DRAIN_DISCARD:
        reasons.add(DRAIN)
    annotated = packet.discard.get(port)
    if annotated is not None:
        reasons.add(annotated[0])
    for reason in REASONS:
        if reason in reasons:
            return reason
    return None


class Range:
    """A counter value the model knows exactly or only between two bounds."""

    def __init__(self):
        self.low = 0
        self.high = 0

    def add(self, count=1, certain=True):
        self.high += count
        if certain:
            self.low += count

    def holds(self, value, bits):
        if self.high <= bits:
            return self.low <= value <= self.high
        if self.low == self.high:
            return value == self.low & bits
        return True


class CauseEvents:
    """When each interrupt cause was set and cleared, each time as an interval of link cycles."""

    def __init__(self):
        self.events = defaultdict(list)
        self.clears = defaultdict(list)

    def event(self, bit, early, late, certain=True):
        self.events[bit].append((early, late, certain))

    def clear(self, bit, early, late):
        self.clears[bit].append((early, late))

    # Return 1 or 0 when the model knows the cause, None when timing leaves it free
    def expected(self, bit, events):
        clears = self.clears.get(bit, [])
        last_early, last_late = max(clears, key=lambda item: item[1]) if clears else (-1, -1)
        state = 0
        for early, late, certain in events:
            if early > last_late and certain:
                return 1
            if late >= last_early:
                state = None
        return state


class StatsModel:
    """Expected statistics counters and interrupt causes, from the packets the testbench saw."""

    def __init__(self, num_ports):
        self.num_ports = num_ports
        self.causes = CauseEvents()
        self.ecc = []
        self.credit_violations = []
        self.reset_at = -1
        self.res_read_at = [-1] * num_ports
        # Set by the environment to the model's test of whether a column may mark
        self.marking_possible = None

    # Clear everything on a core reset
    def core_reset(self, cycle):
        self.reset_at = cycle
        self.causes = CauseEvents()
        self.ecc = []
        self.credit_violations = []
        self.res_read_at = [cycle] * self.num_ports

    # Follow the register writes that set or clear causes
    def register_write(self, address, value, cycle):
        if address == regs.REG_INT_STATUS:
            for cause in CAUSES:
                if (value >> cause) & 1:
                    self.causes.clear(cause, cycle - 4, cycle)
        elif address == regs.REG_INT_SET:
            for cause in CAUSES:
                if (value >> cause) & 1:
                    self.causes.event(cause, cycle - 4, cycle)
        elif address == regs.REG_DRAIN_CTRL:
            go = value & regs.DRAIN_GO
            resume = value & regs.DRAIN_RESUME
            if go and not resume:
                self.causes.event(bit_index(regs.INT_DRAIN_DONE), cycle, cycle + 100000)

    def ecc_event(self, column, kind, early, late, certain=True):
        """One corrected or uncorrectable data word or descriptor in a column."""
        self.ecc.append((column, kind, certain))
        self.causes.event(ECC_KINDS[kind][2], early, late, certain)

    def credit_violation(self, row, early, late, certain=True):
        """One crosspoint of the row refused a packet."""
        self.credit_violations.append((row, certain))
        self.causes.event(bit_index(regs.INT_CREDIT_VIOL), early, late, certain)

    # A packet counts from its last word, or from its start if a link reset cut it
    def closed_at(self, packet):
        if packet.in_cycle is not None:
            return packet.in_cycle
        return packet.sent_cycle if packet.link_lost else None

    def counted(self, packet):
        closed = self.closed_at(packet)
        return closed is not None and closed > self.reset_at

    # Build the expected value of every counter
    def expected(self, packets, cut, now):
        values = defaultdict(Range)
        cause_events = defaultdict(list)
        for bit, events in self.causes.events.items():
            cause_events[bit].extend(events)
        for packet in packets:
            if not self.counted(packet):
                continue
            certain = not packet.stats_free
            early = packet.sent_cycle
            late = max(self.closed_at(packet), now) if packet.in_cycle is None else (
                packet.in_cycle + SETTLE)
            src = packet.src
            if packet.outcome == DROP_DISABLED:
                values[stat_address(src, regs.REG_STAT_IN_DISABLED_OFFSET)].add(1, certain)
                continue
            if packet.outcome == DROP_PROTOCOL:
                values[stat_address(src, regs.REG_STAT_IN_PROTO_OFFSET)].add(1, certain)
                values[regs.REG_PROTO_ERRORS].add(1, certain)
                if packet.plane_drop:
                    values[stat_address(src, regs.REG_STAT_IN_PLANE_OFFSET)].add(1, certain)
                cause_events[bit_index(regs.INT_PROTOCOL)].append((early, late, certain))
                continue

            # Count every packet under header rule 3 or 4, refused or not
            cls = packet.cls
            values[stat_address(src, regs.REG_STAT_IN_PKTS_OFFSET, cls)].add(1, certain)
            values[stat_address(src, regs.REG_STAT_IN_BYTES_LO_OFFSET, cls)].add(packet.length,
                                                                                  certain)
            if packet.outcome == DROP_MARKED:
                values[stat_address(src, regs.REG_STAT_IN_MARKED_OFFSET)].add(1, certain)
            elif packet.maybe_marked:
                values[stat_address(src, regs.REG_STAT_IN_MARKED_OFFSET)].add(1, False)
            if filler_closed(packet):
                values[stat_address(src, regs.REG_STAT_IN_LINK_LOSS_OFFSET)].add(1, certain)
                cause_events[bit_index(regs.INT_LINK_LOSS)].append((early, late, certain))
            elif length_error(packet):
                values[stat_address(src, regs.REG_STAT_IN_LENGTH_OFFSET)].add(1, certain)

            # Sent or discarded at each output of the mask
            for port in packet.outputs(self.num_ports):
                self.congestion(values, packet, port, cut, now, certain)
                if port in packet.delivered or port in cut.get(packet.ident, ()):
                    values[stat_address(port, regs.REG_STAT_OUT_PKTS_OFFSET, cls)].add(1, certain)
                    values[stat_address(port, regs.REG_STAT_OUT_BYTES_LO_OFFSET, cls)].add(
                        packet.length, certain)
                    if port in packet.poisoned:
                        values[stat_address(port, regs.REG_STAT_OUT_POISONED_OFFSET)].add(
                            1, certain)
                    continue
                if packet.outcome == CREDIT_REFUSED:
                    values[stat_address(src, regs.REG_STAT_IN_CREDIT_VIOL_OFFSET)].add(1, certain)
                    values[regs.REG_CREDIT_VIOL].add(1, certain)
                    cause_events[bit_index(regs.INT_CREDIT_VIOL)].append((early, late, certain))
                    continue
                annotated = packet.discard.get(port)
                if annotated is not None and annotated[0] is None:
                    continue
                if annotated is not None and isinstance(annotated[0], tuple):
                    for reason in annotated[0]:
                        values[stat_address(port, REASON_OFFSET[reason])].add(1, False)
                    continue
                reason = discard_reason(packet, port)
                if reason is None:
                    continue
                values[stat_address(port, REASON_OFFSET[reason])].add(1, certain)
                if reason == TIMEOUT:
                    cause_events[bit_index(regs.INT_TIMEOUT)].append((early, now, certain))

        # Add the ECC events and credit violations the tests reported
        for column, kind, certain in self.ecc:
            column_offset, total, _ = ECC_KINDS[kind]
            values[stat_address(column, column_offset)].add(1, certain)
            values[total].add(1, certain)
        for row, certain in self.credit_violations:
            values[stat_address(row, regs.REG_STAT_IN_CREDIT_VIOL_OFFSET)].add(1, certain)
            values[regs.REG_CREDIT_VIOL].add(1, certain)

        causes = {cause: self.causes.expected(cause, cause_events.get(cause, []))
                  for cause in CAUSES}
        return values, causes


    def congestion(self, values, packet, port, cut, now, certain):
        """Count a copy in OUT_CONGESTED if the switch marked it.

        A copy is counted exactly where a test predicted its mark or the
        header showed it. A copy whose header cannot tell (the sender's bit
        set) or that was cut or dropped after its read may be counted while
        its column may mark.
        """
        address = stat_address(port, regs.REG_STAT_OUT_CONGESTED_OFFSET)
        decided = packet.congested.get(port)
        if decided is None and port in packet.congested_seen:
            decided = packet.congested_seen[port]
            if decided is None:
                values[address].add(1, False)
                return
        if decided is not None:
            if decided:
                values[address].add(1, certain)
            return
        first = packet.sent_cycle if packet.sent_cycle is not None else 0
        if self.marking_possible is not None and self.marking_possible(port, first, now):
            read = port in cut.get(packet.ident, ()) or discard_reason(packet, port) == DISABLED
            if read or packet.outcome not in (DROP_MARKED, DROP_ERROR, DRAIN_DISCARD,
                                              CREDIT_REFUSED):
                values[address].add(1, False)

    def residence_bounds(self, packets, port):
        """Bounds of MAX_RES on one output from the packets delivered since the last read.

        A copy timed at the ports gives its residence within the bound of the
        residence stamp, saturated. Any other copy gives a loose upper bound
        from its send and delivery, and the read is skipped if that passes 16 bits.
        """
        read_at = self.res_read_at[port]
        upper = 0
        lower = 0
        loose = 0
        for packet in packets:
            cycle = packet.delivered.get(port)
            if cycle is None or not self.counted(packet) or cycle <= read_at:
                continue
            timed = copy_residence(packet, port)
            if timed is not None:
                lower = max(lower, timed[0])
                upper = max(upper, timed[1])
                continue
            loose = max(loose, int((cycle - packet.sent_cycle + 2) * CORE_PER_LINK) + 8)
            if packet.sent_cycle > read_at:
                lower = max(lower, 1)
        if loose > RES_BITS:
            return None
        return lower, max(upper, loose)

    def all_addresses(self, port, classes):
        """Every counter of one port, byte counters low word only."""
        addresses = []
        for cls in range(classes):
            for offset in ("IN_PKTS", "IN_BYTES_LO", "OUT_PKTS", "OUT_BYTES_LO"):
                addresses.append(stat_address(port, regs[f"REG_STAT_{offset}_OFFSET"], cls))
        for name in ("IN_PROTO", "IN_DISABLED", "IN_MARKED", "IN_CREDIT_VIOL", "IN_LINK_LOSS",
                     "IN_LENGTH", "OUT_DISC_MARKED", "OUT_DISC_ERRORED", "OUT_DISC_TIMEOUT",
                     "OUT_DISC_DISABLED", "OUT_DISC_DRAIN", "OUT_POISONED", "ECC_DATA_CORR",
                     "ECC_DATA_UNCORR", "ECC_DESC_CORR", "ECC_DESC_UNCORR", "IN_PLANE",
                     "OUT_CONGESTED"):
            addresses.append(stat_address(port, regs[f"REG_STAT_{name}_OFFSET"]))
        return addresses

