"""Congestion marking rule, COL_MARK fields and crosspoint occupancy."""

from collections import defaultdict, deque

# Header mark bit and COL_MARK fields
MARK_BIT = 85
MARK_FLAG = 1 << MARK_BIT
THRESHOLD_W = 5
THRESHOLD_BITS = (1 << THRESHOLD_W) - 1
THRESHOLD_STRIDE = 8
ENABLE_BIT = 31
CLASSES = 4
COL_MARK_WRITABLE = (1 << ENABLE_BIT) | sum(THRESHOLD_BITS << (THRESHOLD_STRIDE * cls)
                                            for cls in range(CLASSES))

# Thresholds are in sixteenths of the region, so 16 marks only a full region
SIXTEENTHS = 16
THRESHOLD_ALWAYS = 0
THRESHOLD_FULL = 16
THRESHOLD_NEVER = 17

# ROW_REGION fields
REGION_STRIDE = 8
REGION_BITS = 0xFF


def mark_decision(held_words, region_words, threshold, enabled):
    """Whether a packet is marked: 16 H >= k Z while the column's marking is on.

    held_words is H, the words of the packet's class in the crosspoint as the
    read command of its first word arrives, region_words is Z from the row's
    applied ROW_REGION, and threshold is k from COL_MARK, 0 to 31.
    """
    if not enabled:
        return False
    return SIXTEENTHS * held_words >= threshold * region_words


def encode_col_mark(thresholds, enabled):
    """COL_MARK value for up to four class thresholds (0 to 31) and the enable."""
    value = (1 << ENABLE_BIT) if enabled else 0
    for cls, threshold in enumerate(thresholds):
        if not 0 <= threshold <= THRESHOLD_BITS or cls >= CLASSES:
            raise ValueError(f"threshold {threshold} of class {cls} does not fit COL_MARK")
        value |= threshold << (THRESHOLD_STRIDE * cls)
    return value


def decode_col_mark(value):
    """Four class thresholds and the enable of a COL_MARK value, reserved bits ignored."""
    thresholds = tuple((value >> (THRESHOLD_STRIDE * cls)) & THRESHOLD_BITS
                       for cls in range(CLASSES))
    return thresholds, bool((value >> ENABLE_BIT) & 1)


def region_words(row_region, cls):
    """Region size in words of a class from a ROW_REGION value."""
    return (row_region >> (REGION_STRIDE * cls)) & REGION_BITS


def encode_row_region(sizes):
    value = 0
    for cls, size in enumerate(sizes):
        value |= (size & REGION_BITS) << (REGION_STRIDE * cls)
    return value


def mark_of(word):
    return (word >> MARK_BIT) & 1


def with_mark(word, mark=True):
    """Header word with the mark bit set, or as sent when mark is false.

    The switch only ever sets the bit, so a word sent with it set keeps it.
    """
    return word | MARK_FLAG if mark else word


def smallest_marked(region, threshold):
    """Least H that marks under (Z, k), or None when no H up to Z marks."""
    for held in range(region + 1):
        if SIXTEENTHS * held >= threshold * region:
            return held
    return None


def drained_holds(words):
    """H of each packet of one (input, output, class) read after every word was written.

    words lists the packets in arrival order. A packet holds its own words and
    those of every later packet, because every earlier one has left.
    """
    holds = []
    remaining = sum(words)
    for count in words:
        holds.append(remaining)
        remaining -= count
    return holds


def drained_marks(words, region, threshold, enabled):
    """Expected mark of each packet in arrival order, for the drained case."""
    return [mark_decision(held, region, threshold, enabled) for held in drained_holds(words)]


class OccupancyLedger:
    """Words held per (input, output, class), packet by packet in arrival order.

    It fits the drained case, where every word of the held packets is written
    before the first of them is read and nothing is written while they are
    read. Record each packet with write() once it is fully written, then take
    its H with read() when its first word is read. Words are port words, or
    slice words for a gang, as the caller counts them.
    """

    def __init__(self):
        self.queues = defaultdict(deque)

    def write(self, src, dst, cls, ident, words):
        self.queues[(src, dst, cls)].append((ident, words))

    def held(self, src, dst, cls):
        return sum(words for _, words in self.queues[(src, dst, cls)])

    def pending(self, src, dst, cls):
        """Packets still held, as (ident, words), oldest first."""
        return list(self.queues[(src, dst, cls)])

    def read(self, src, dst, cls, ident=None):
        """H of the oldest held packet at its first word read, which then frees it.

        A class leaves its crosspoint in arrival order, so the packet read must
        be the oldest, and ident, when given, is checked against it.
        """
        queue = self.queues[(src, dst, cls)]
        if not queue:
            raise AssertionError(f"read from empty crosspoint ({src}, {dst}) class {cls}")
        held = self.held(src, dst, cls)
        head, _ = queue.popleft()
        if ident is not None and head != ident:
            raise AssertionError(f"crosspoint ({src}, {dst}) class {cls} read packet {ident} "
                                 f"ahead of packet {head}")
        return held

    def discard(self, src, dst, cls, ident=None):
        """Free the oldest held packet whole, with no decision."""
        self.read(src, dst, cls, ident)

    def expected_marks(self, src, dst, cls, region, threshold, enabled):
        """Expected mark per packet ident of every held packet, in arrival order.

        The ledger is left unchanged, so the same fill can be judged under
        other settings.
        """
        queue = self.pending(src, dst, cls)
        marks = drained_marks([words for _, words in queue], region, threshold, enabled)
        return {ident: mark for (ident, _), mark in zip(queue, marks)}

    def clear(self):
        self.queues.clear()
