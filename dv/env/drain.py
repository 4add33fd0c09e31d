"""Row drain procedure and row mode setup."""

from cocotb.triggers import RisingEdge

from adapter import decode_credit
from mcq_defs import COUNT_MOD, MODE_FOUR, MODE_ONE, MODE_TWO, XP_DEPTH
from mcq_regs import regs
from model import DELIVER, DRAIN_DISCARD, class_count

# A full crosspoint of 128 words served once per round of 31 loaded inputs
# takes about 4,000 link cycles to empty, so the bound leaves room above it.
DRAIN_LIMIT = 6000
LINK_LIMIT = 2000
BASE_LIMIT = 1000
POLL_CYCLES = 8


class DrainError(AssertionError):
    pass


def default_regions(mode):
    return [XP_DEPTH // class_count(mode)] * class_count(mode)


def pack_regions(sizes):
    value = 0
    for cls, size in enumerate(sizes):
        shift = regs.ROW_REGION_SIZE_SHIFT(cls)
        value |= (size << shift) & regs.ROW_REGION_SIZE_MASK(cls)
    return value


def commit_command(index):
    return regs.COMMIT_GO | ((index << regs.COMMIT_INDEX_SHIFT) & regs.COMMIT_INDEX_MASK)


def command(index, *flags):
    value = regs.DRAIN_GO | ((index << regs.DRAIN_INDEX_SHIFT) & regs.DRAIN_INDEX_MASK)
    for flag in flags:
        value |= flag
    return value


async def read_bit(env, address, bit):
    return (await env.read_reg(address) >> bit) & 1


async def wait_until(env, condition, limit, what):
    """Wait on the link clock for a condition, and fail the test past the bound."""
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise DrainError(f"{what} not seen within {limit} link cycles")
        await RisingEdge(env.dut.link_clk)
    return env.cycle - start


async def wait_register(env, address, bit, value, limit, what):
    start = env.cycle
    while await read_bit(env, address, bit) != value:
        if env.cycle - start > limit:
            raise DrainError(f"{what} not seen within {limit} link cycles")
        await env.cycles(POLL_CYCLES)
    return env.cycle - start


def link_idle(env, row):
    return not env.inflight[row] and env.sources[row].idle() and not env.in_packet[row]


def link_started(env, row):
    inflight = len(env.inflight[row])
    return inflight == 0 or (inflight == 1 and env.in_packet[row])


class SettingWatch:
    """Credit tap that records each change of mode and epoch in every row's good words."""

    def __init__(self, env, inner=None):
        self.env = env
        self.inner = inner
        self.seen = [None] * env.num_ports
        self.history = [[] for _ in range(env.num_ports)]

    def __call__(self, port, word, cycle):
        fields = decode_credit(word)
        if fields["crc_ok"]:
            setting = (fields["mode"], fields["epoch"])
            if setting != self.seen[port]:
                self.seen[port] = setting
                self.history[port].append(setting)
        if self.inner is not None:
            return self.inner(port, word, cycle)
        return word

    def expect(self, port, settings, what):
        if self.history[port] != list(settings):
            self.env.error(f"{what}: credit port {port} went through mode and epoch "
                           f"{self.history[port]}, expected {list(settings)}")


class RowDrain:
    """One pass of the software procedure for a row, step by step.

    A test that needs to act between the steps calls them itself; `drain_row`
    runs them all in order.
    """

    def __init__(self, env, row, mode=None, regions=None, discard=False, commit=True,
                 limit=DRAIN_LIMIT):
        self.env = env
        self.row = row

        # Drain a gang through its leader, with the four lane adapters reset together
        self.adapter = env.sender(row)
        self.lanes = getattr(self.adapter, "lanes", [self.adapter])
        self.mode = self.lanes[0].mode if mode is None else mode
        if regions is None:
            regions = self.lanes[0].region_sizes if mode is None else default_regions(self.mode)
        self.regions = list(regions)
        self.discard = discard
        self.commit = commit
        self.limit = limit
        self.refused = False
        self.cycles = None
        self.old_mode = None
        self.old_saved = None
        self.old_sizes = None
        self.lane_saved = None
        self.lane_sizes = None
        self.started = None
        self.before = None
        self.epoch = None

    # Keep the epoch rule before a drain starts
    async def check_epoch(self):
        for lane in self.lanes:
            if not lane.words_accepted:
                self.env.log.info("drain: row %d waits for a credit word of epoch %d first",
                                  lane.port, lane.epoch)
                await wait_until(self.env, lambda: lane.words_accepted > 0, BASE_LIMIT,
                                 f"row {lane.port}: credit word of epoch {lane.epoch}")

    # Stop the adapter and let its link finish
    # Without wait_link the drain may start inside the last packet, but never
    # before its first word, because the switch cannot see a packet that has not
    # begun and could report the row empty ahead of it.
    async def stop(self, wait_link=True):
        self.adapter.stopped = True
        rows = [lane.port for lane in self.lanes]
        if wait_link:
            await wait_until(self.env, lambda: all(link_idle(self.env, row) for row in rows),
                             LINK_LIMIT, f"row {self.row}: link idle after the adapter stopped")
        else:
            await wait_until(self.env, lambda: all(link_started(self.env, row) for row in rows),
                             LINK_LIMIT,
                             f"row {self.row}: last packet started after the adapter stopped")

    # Write the shadows and commit the row
    async def write_commit(self):
        env = self.env
        if not self.commit:
            return
        await env.write_reg(regs.REG_ROW_MODE(self.row), self.mode)
        await env.write_reg(regs.REG_ROW_REGION(self.row), pack_regions(self.regions))
        await env.write_reg(regs.REG_ROW_COMMIT, commit_command(self.row))
        self.refused = bool(await read_bit(env, regs.REG_COMMIT_ERROR, self.row))
        if self.refused:
            env.error(f"row {self.row}: commit of mode {self.mode} regions {self.regions} refused")
            await env.write_reg(regs.REG_COMMIT_ERROR, 1 << self.row)
            self.commit = False

    # Start the drain, marking packets that a discard may drop
    async def start(self):
        env = self.env
        if self.discard:
            for (src, _, _), flow in env.scoreboard.flows.items():
                if src != self.row:
                    continue
                for packet in flow:
                    if packet.outcome == DELIVER:
                        packet.outcome = DRAIN_DISCARD
        self.old_mode = self.lanes[0].mode
        self.lane_saved = [[list(counts) for counts in lane.saved] for lane in self.lanes]
        self.lane_sizes = [[[len(queue) for queue in sizes] for sizes in lane.sizes]
                           for lane in self.lanes]
        self.old_saved = self.lane_saved[0]
        self.old_sizes = self.lane_sizes[0]
        self.before = await read_bit(env, regs.REG_ROW_EPOCH, self.row)
        flags = [regs.DRAIN_DISCARD] if self.discard else []
        await env.write_reg(regs.REG_DRAIN_CTRL, command(self.row, *flags))
        self.started = env.cycle

    async def wait(self):
        env = self.env
        self.cycles = await wait_register(env, regs.REG_DRAIN_STATUS, self.row, 1, self.limit,
                                          f"row {self.row}: DRAIN_STATUS after the drain command")
        if self.commit and await read_bit(env, regs.REG_ROW_PENDING, self.row):
            env.error(f"row {self.row}: ROW_PENDING still set with the row drained")
        await self.read_epoch()
        env.log.info("drain: row %d drained and held after %d link cycles, epoch %d", self.row,
                     self.cycles, self.epoch)
        if self.before is not None and self.epoch != self.before ^ 1:
            env.error(f"row {self.row}: ROW_EPOCH bit {self.epoch} after the drain, "
                      f"expected {self.before ^ 1}")

    # Read the epoch that software gives the adapter
    async def read_epoch(self):
        self.epoch = await read_bit(self.env, regs.REG_ROW_EPOCH, self.row)
        return self.epoch

    # Reset the adapter with the new mode, regions and the epoch read
    def reset_adapter(self):
        env = self.env
        env.model.set_row_mode(self.row, self.mode)
        for lane in self.lanes:
            lane.reconfigure(self.mode, self.regions, self.epoch)

    async def wait_base(self):
        await wait_until(self.env, lambda: all(lane.based() for lane in self.lanes), BASE_LIMIT,
                         f"row {self.row}: a base for every group in epoch {self.epoch}")

    def check_counts(self, lost=None):
        """With the mode kept, each base is the old count plus the packets written since.

        `lost` gives, by (column, class), the charged packets that the switch never wrote.
        """
        if self.lane_saved is None or self.old_mode != self.mode:
            return
        if not all(lane.based() for lane in self.lanes):
            return
        lost = lost or {}
        for lane, old_saved, old_sizes in zip(self.lanes, self.lane_saved, self.lane_sizes):
            for col in range(self.env.num_ports):
                for cls in range(min(lane.classes, len(old_saved[col]))):
                    written = old_sizes[col][cls] - lost.get((col, cls), 0)
                    want = (old_saved[col][cls] + written) % COUNT_MOD
                    seen = lane.saved[col][cls]
                    if seen != want:
                        self.env.error(f"row {lane.port} column {col} class {cls}: count "
                                       f"{seen} after the drain, expected {want}")

    async def resume(self):
        env = self.env
        await env.write_reg(regs.REG_DRAIN_CTRL, command(self.row, regs.DRAIN_RESUME))
        if await read_bit(env, regs.REG_DRAIN_STATUS, self.row):
            env.error(f"row {self.row}: DRAIN_STATUS still set after resume")
        self.adapter.stopped = False
        self.adapter.blocked = False
        env.log.info("drain: row %d resumed in mode %d, regions %s, epoch %d", self.row,
                     self.lanes[0].mode, self.lanes[0].region_sizes, self.lanes[0].epoch)


async def drain_row(env, row, mode=None, regions=None, discard=False, commit=True,
                    limit=DRAIN_LIMIT, wait_link=True, resume=True, in_step=True, lost=None):
    """Run the row drain procedure and return the finished RowDrain.

    The adapter is reset after every drain, with or without a commit, because the
    epoch toggles at each drain end. With `in_step`, a drain that keeps the mode
    checks that every charged packet returned its count, less `lost`.
    """
    drain = RowDrain(env, row, mode, regions, discard, commit, limit)
    env.log.info("drain: row %d to mode %s, regions %s, discard %d, commit %d", row,
                 drain.mode, drain.regions, discard, commit)
    await drain.check_epoch()
    await drain.stop(wait_link)
    await drain.write_commit()
    await drain.start()
    await drain.wait()
    drain.reset_adapter()
    await drain.wait_base()
    if in_step:
        drain.check_counts(lost)
    if resume:
        await drain.resume()
    return drain


async def set_row_modes(env, rows, mode, regions=None, limit=DRAIN_LIMIT):
    """Put idle rows into a mode at the start of a test, by one drain of each."""
    if regions is None:
        regions = default_regions(mode)
    drains = [RowDrain(env, row, mode, regions, limit=limit) for row in rows]
    env.log.info("drain: rows %s to mode %d with regions %s", list(rows), mode, regions)
    for drain in drains:
        await drain.stop(wait_link=False)
    for drain in drains:
        await drain.write_commit()
    for drain in drains:
        await drain.start()
    for drain in drains:
        await drain.wait()
    for drain in drains:
        drain.reset_adapter()
    for drain in drains:
        await drain.wait_base()
    for drain in drains:
        await drain.resume()
    return drains


__all__ = ["DrainError", "RowDrain", "SettingWatch", "command", "commit_command",
           "default_regions", "drain_row", "pack_regions", "set_row_modes", "MODE_ONE", "MODE_TWO",
           "MODE_FOUR"]
