"""Gang lanes: split, reassembly and the egress monitor of an output gang."""

from collections import deque

from cocotb.utils import get_time_from_sim_steps

from mcq_defs import D, MODE_FOUR, MODE_ONE, MODE_TWO, XP_DEPTH
from mcq_regs import regs

LANES = 4
CLASSES = D["CLASSES"]
MIN_REGION = D["MIN_REGION"]
CLASSES_OF_MODE = {MODE_ONE: 1, MODE_TWO: 2, MODE_FOUR: 4}

# Register offsets, taken from the header once it names them
REG_GANG = regs.REG_GANG if "REG_GANG" in regs else 0x058
REG_GANG_STATUS = regs.REG_GANG_STATUS if "REG_GANG_STATUS" in regs else 0x05C
STATUS_ACTIVE_MASK = 0xFF
STATUS_PENDING_SHIFT = 8


class RowShadows:
    """Row shadows and the member row commits that a split applies.

    A commit naming a member of an active gang is checked at once and held.
    The split applies the shadow of that moment if it still passes the
    checks, and leaves the row's epoch as it was.
    """

    def __init__(self, ports):
        self.ports = ports
        self.reset()

    def reset(self):
        self.modes = [regs.ROW_MODE_RESET & regs.ROW_MODE_MASK] * self.ports
        self.regions = [regs.ROW_REGION_RESET] * self.ports
        self.held = set()

    def sizes(self, row):
        region = self.regions[row]
        return [(region & regs.ROW_REGION_SIZE_MASK(cls)) >> regs.ROW_REGION_SIZE_SHIFT(cls)
                for cls in range(CLASSES)]

    def valid(self, row):
        mode, sizes = self.modes[row], self.sizes(row)
        if mode not in CLASSES_OF_MODE or sum(sizes) > XP_DEPTH:
            return False
        used = CLASSES_OF_MODE[mode]
        return all(size >= MIN_REGION if cls < used else size == 0
                   for cls, size in enumerate(sizes))

    def write(self, address, value, mask, member):
        """Follow a write the switch accepted; member(row) is true for a ganged member row."""
        offset = address - regs.REG_ROW_MODE(0)
        if 0 <= offset < self.ports * regs.REG_ROW_STRIDE:
            row, field = divmod(offset, regs.REG_ROW_STRIDE)
            if field == regs.REG_ROW_MODE_OFFSET:
                kept = self.modes[row] & ~mask
                self.modes[row] = (kept | value & mask) & regs.ROW_MODE_MASK
            elif field == regs.REG_ROW_REGION_OFFSET:
                self.regions[row] = (self.regions[row] & ~mask | value & mask) & 0xFFFFFFFF
        elif address == regs.REG_ROW_COMMIT and value & mask & regs.COMMIT_GO:
            row = (value & mask & regs.COMMIT_INDEX_MASK) >> regs.COMMIT_INDEX_SHIFT
            if row < self.ports and member(row) and self.valid(row):
                self.held.add(row)

    def take(self, row):
        """Mode and region sizes that the split applies to a member row, or None."""
        if row not in self.held:
            return None
        self.held.discard(row)
        if not self.valid(row):
            return None
        used = CLASSES_OF_MODE[self.modes[row]]
        return self.modes[row], self.sizes(row)[:used]


def group_of(port):
    return port // LANES


def leader_of(port):
    return LANES * (port // LANES)


def beats_of(words):
    return (words + LANES - 1) // LANES


def split(words, tuser=None, pad=0):
    """Lane frames (data, tuser) of a packet, word k on lane k mod 4 at beat k / 4."""
    if tuser is None:
        tuser = [0] * len(words)
    beats = max(1, beats_of(len(words)))
    lanes = []
    for lane in range(LANES):
        data = []
        user = []
        for beat in range(beats):
            index = LANES * beat + lane
            data.append(words[index] if index < len(words) else pad)
            user.append(tuser[index] if index < len(words) else 0)
        lanes.append((data, user))
    return lanes


def split_packet(packet):
    """Lane frames an adapter sends for a packet, a copy the test may edit."""
    if packet.lane_frames is not None:
        return [(list(data), list(user)) for data, user in packet.lane_frames]
    return split(packet.words, packet.tuser)


def reassemble(lanes, count):
    """Packet words from lane words, None where a lane falls short."""
    words = []
    for index in range(count):
        lane = lanes[index % LANES]
        beat = index // LANES
        words.append(lane[beat] if beat < len(lane) else None)
    return words


def pad_lanes(count):
    """Lanes that carry a pad in the last beat of a packet of `count` words."""
    last = (count - 1) % LANES
    return list(range(last + 1, LANES))


def self_check():
    """Check split and reassembly against each other for every packet size."""
    for count in range(1, 11):
        words = [0x1000 + index for index in range(count)]
        tuser = [0] * count
        tuser[-1] = 1
        lanes = split(words, tuser)
        beats = beats_of(count)
        assert all(len(data) == beats and len(user) == beats for data, user in lanes), count
        assert reassemble([data for data, _ in lanes], count) == words, count
        for lane in pad_lanes(count):
            assert lanes[lane][0][-1] == 0 and lanes[lane][1][-1] == 0, (count, lane)
        for index, word in enumerate(words):
            assert lanes[index % LANES][0][index // LANES] == word, (count, index)
        assert lanes[(count - 1) % LANES][1][(count - 1) // LANES] == 1, count
    assert [beats_of(count) for count in (1, 4, 5, 8, 9, 10)] == [1, 1, 2, 2, 3, 3]
    assert pad_lanes(4) == [] and pad_lanes(5) == [1, 2, 3] and pad_lanes(10) == [2, 3]
    assert reassemble([[1], [2], [], [4]], 4) == [1, 2, None, 4]
    _check_round_trip()


class _Bench:
    """Just enough of the environment for a gang monitor outside the simulator."""

    def __init__(self, num_ports):
        from model import FabricModel
        from scoreboard import Scoreboard
        self.model = FabricModel(num_ports)
        self.scoreboard = Scoreboard(num_ports, self.model)
        self.errors = []

    def error(self, text):
        self.errors.append(text)


def _check_round_trip():
    """Send packets of every size through the gang adapter accounting and the egress monitor."""
    import random

    from adapter import Adapter, GangAdapter, SetTracker
    from model import build_packet

    bench = _Bench(8)
    model = bench.model
    model.gangs = {0, 1}
    tracker = SetTracker(model, 0)
    lanes = [Adapter(row, 8, model, [128]) for row in range(LANES)]
    gang = GangAdapter(0, lanes, model)
    rng = random.Random(5)
    egress = GangEgress(bench, 1)

    # Check each crosspoint's charge, then the monitor's reassembly, for every size
    for count in range(1, 11):
        packet = build_packet(rng, count, 0, 1 << LANES, 0, 32 * count)
        assert gang.pick(0) is None
        gang.enqueue(packet)
        assert gang.pick(0) is packet, count
        beats = beats_of(count)
        for lane, adapter in enumerate(lanes):
            for column in range(8):
                used = beats if column == LANES + lane else 0
                assert adapter.free[column][0] == 128 - used, (count, lane, column)
        bench.scoreboard.expect(packet)
        for lane, (data, user) in enumerate(split_packet(packet)):
            egress.receive(lane, Frame(data, user), count)
        assert packet.delivered == {LANES: count}, count
        for lane, adapter in enumerate(lanes):
            adapter.free[LANES + lane][0] += adapter.sizes[LANES + lane][0].popleft()
            tracker.departed(lane, LANES + lane, 0, 1, count)
    assert not tracker.errors and not tracker.open_sets() and tracker.checked == 10

    # Check that a pad with data and a lane of the wrong length are caught
    packet = build_packet(rng, 20, 0, 1 << LANES, 0, 32 * 5)
    bench.scoreboard.expect(packet)
    frames = split_packet(packet)
    frames[3][0][-1] = 1
    frames[2][0].pop()
    frames[2][1].pop()
    for lane, (data, user) in enumerate(frames):
        egress.receive(lane, Frame(data, user), 20)
    assert not bench.scoreboard.errors, bench.scoreboard.errors
    assert any("pad on lane 3" in text for text in bench.errors), bench.errors
    assert any("lane 2 carries 1 words" in text for text in bench.errors), bench.errors

    # Check that lanes advancing apart are caught
    tracker.departed(1, LANES + 1, 0, 1, 0)
    tracker.departed(0, LANES, 0, 1, 5)
    tracker.departed(2, LANES + 2, 0, 1, 0)
    assert tracker.open_sets() == {(0, LANES, 0): [1, 1, 1, 0]}
    tracker.departed(3, LANES + 3, 0, 1, 0)
    assert tracker.errors and not tracker.open_sets()


class Frame:
    def __init__(self, tdata, tuser):
        self.tdata = tdata
        self.tuser = tuser


class GangEgress:
    """Collects the four lanes of an output gang and hands whole packets to the scoreboard."""

    def __init__(self, env, group, start_limit=None):
        self.env = env
        self.group = group
        self.port = LANES * group
        self.lanes = [deque() for _ in range(LANES)]
        self.packets = 0
        self.pads = 0
        self.start_limit = start_limit
        self.widest_start = 0

    def pending(self):
        return any(self.lanes)

    def receive(self, lane, frame, cycle):
        data = list(frame.tdata)
        user = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(data)
        start = getattr(frame, "sim_time_start", None)
        if start is not None:
            start = get_time_from_sim_steps(start, "ps")
        self.lanes[lane].append((data, list(user), start))
        while all(self.lanes):
            entries = [queue.popleft() for queue in self.lanes]
            self._check_start([start for _, _, start in entries])
            self._check([(data, user) for data, user, _ in entries], cycle)

    # Lanes with equal tready start a packet within one link cycle of each other
    def _check_start(self, starts):
        if self.start_limit is None or None in starts:
            return
        spread = max(starts) - min(starts)
        self.widest_start = max(self.widest_start, spread)
        if spread > self.start_limit:
            self.env.error(f"output gang {self.port}: lanes started a packet {spread} ps apart, "
                           f"limit {self.start_limit} ps")

    # Check one packet's four lane frames and pass the reassembled packet on
    def _check(self, frames, cycle):
        from model import ident_of
        env = self.env
        board = env.scoreboard
        header = frames[0][0][0] if frames[0][0] else 0
        packet = board.packets.get(ident_of(header))
        where = f"output gang {self.port}"
        if packet is None:
            env.error(f"{where}: unknown packet, lane 0 first word {header:#066x}")
            return
        where = f"{where}: packet {packet.ident} from input {packet.src}"
        count = packet.declared_words
        beats = beats_of(count)
        if packet.ident in board.before_reset:
            self._after_core_reset(packet, frames, where)
            return

        # Check lane framing, pads and tuser
        for lane, (data, user) in enumerate(frames):
            if len(data) != beats:
                env.error(f"{where}: lane {lane} carries {len(data)} words, expected {beats}")
            if any(user[:-1]):
                env.error(f"{where}: lane {lane} tuser {user}, expected high on the last word only")
        for lane in pad_lanes(count):
            data = frames[lane][0]
            if len(data) == beats and data[-1] != 0:
                env.error(f"{where}: pad on lane {lane} is {data[-1]:#x}, expected zero")
            self.pads += 1
        lasts = [user[-1] if user else 0 for _, user in frames]
        if len(set(lasts)) != 1:
            env.error(f"{where}: tuser on the last word differs between lanes {lasts}")

        # Reassemble up to the first missing word
        words = reassemble([data for data, _ in frames], count)
        if None in words:
            words = words[:words.index(None)]
        if not words:
            return
        poisoned = 1 if any(lasts) else 0
        self.packets += 1
        board.egress(self.port, Frame(words, [0] * (len(words) - 1) + [poisoned]), cycle)

    def _after_core_reset(self, packet, frames, where):
        """A packet cut by a core reset: every lane whole, or a prefix ended by a filler."""
        from model import DELIVER
        board = self.env.scoreboard
        expected = split(packet.words[:packet.declared_words])
        whole = all(data == want and not any(user)
                    for (data, user), (want, _) in zip(frames, expected))
        if whole:
            if packet.outcome != DELIVER:
                self.env.error(f"{where} delivered across a core reset, model predicts drop")
            board.late += 1
            board.lost_to_reset -= 1
            return
        for lane, ((data, user), (want, _)) in enumerate(zip(frames, expected)):
            cut = (data and len(data) <= len(want) and data[-1] == 0 and user[-1]
                   and data[:-1] == want[:len(data) - 1] and not any(user[:-1]))
            if not cut and data != want:
                self.env.error(f"{where}: lane {lane} across a core reset is neither whole nor "
                               f"ended by a filler word ({len(data)} words of {len(want)})")
        board.cut_by_reset += 1

    def core_reset(self):
        """Drop lane frames that cannot be paired after a reset cut some lanes before others."""
        dropped = sum(len(queue) for queue in self.lanes)
        for queue in self.lanes:
            queue.clear()
        return dropped
