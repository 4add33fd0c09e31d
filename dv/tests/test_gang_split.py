"""Gang settings across a split."""

import cocotb

from drain import RowDrain, SettingWatch, commit_command, drain_row, pack_regions
from fabric_env import FabricEnv
from gang import LANES, REG_GANG, REG_GANG_STATUS, STATUS_PENDING_SHIFT
from latency import column_mode, set_column
from mcq_defs import CLASSES, D, MAX_WORDS, MIN_BYTES, MODE_FOUR, MODE_ONE, MODE_TWO, XP_DEPTH
from mcq_regs import regs
from model import class_count
from test_gang_cases import send_pairs
from test_gang_contain import Check, timed_sequence
from test_gang_settings import (PORT_PROBES, SIDEBAND_SETTLE, check_shadows,
                                fill_and_release, probe_columns, quanta_value)
from test_gang_traffic import endpoints

GROUP = 1
LEADER = LANES * GROUP
ROWS = list(range(LEADER, LEADER + LANES))
MEMBERS = ROWS[1:]
GROUP_BITS = ((1 << LANES) - 1) << LEADER
MODE_RESERVED = 3
MIN_REGION = D["MIN_REGION"]

DEFAULT_ROW = (MODE_ONE, [XP_DEPTH])
DEFAULT_COLUMN = (None, [0x28, 0x28, 0x28, 0x28])

# Core edges from the split commit by which every group has switched
SWITCH_LIMIT = 400


def epoch_at_split(own, applied):
    """ROW_EPOCH bit of a member row once its group has split.

    The split changes no epoch, so the member returns to the epoch it had
    before the gang formed, whether or not a commit is applied.
    """
    return own


def row_valid(mode, regions):
    """The row commit checks of *Commit and safe points*."""
    if mode == MODE_RESERVED:
        return False
    sizes = list(regions) + [0] * (CLASSES - len(regions))
    used = class_count(mode)
    if sum(sizes) > XP_DEPTH:
        return False
    if any(size < MIN_REGION for size in sizes[:used]):
        return False
    return not any(sizes[used:])


class GroupModel:
    """Active and pending row settings, epochs and column settings of one group's ports."""

    def __init__(self):
        self.active = {row: DEFAULT_ROW for row in ROWS}
        self.pending = {row: None for row in ROWS}
        self.epoch = {row: 0 for row in ROWS}
        self.columns = {column: DEFAULT_COLUMN for column in ROWS}
        self.refused = set()
        self.ganged = False

    # Commits
    def row_commit(self, row, mode, regions):
        if not row_valid(mode, regions):
            self.refused.add(row)
            return False
        self.pending[row] = (mode, list(regions))
        return True

    # The shadow at the moment of the apply is what a pending commit applies
    def rewrite_shadow(self, row, mode, regions):
        if self.pending[row] is not None:
            self.pending[row] = (mode, list(regions))

    def apply(self, row):
        setting = self.pending[row]
        self.pending[row] = None
        if setting is None:
            return False
        if not row_valid(*setting):
            self.refused.add(row)
            return False
        self.active[row] = setting
        return True

    def column_commit(self, column, threshold, quanta):
        self.columns[column] = (threshold, list(quanta))

    # A drain end of a port row, or of the gang through its leader
    def drain(self, row):
        self.apply(row)
        self.epoch[row] ^= 1

    def form(self):
        self.ganged = True

    def split(self):
        self.ganged = False
        for row in MEMBERS:
            self.epoch[row] = epoch_at_split(self.epoch[row], self.apply(row))

    # What the rows show
    def setting(self, row):
        return self.active[LEADER if self.ganged else row]

    def pending_bits(self):
        return [int(self.pending[LEADER if self.ganged else row] is not None) for row in ROWS]

    def epoch_bits(self):
        return [self.epoch[LEADER if self.ganged else row] for row in ROWS]

    def error_bits(self):
        return [int(row in self.refused) for row in ROWS]

    def threshold(self, column):
        return self.columns[column][0]


def bits_of(value):
    return [(value >> row) & 1 for row in ROWS]


def outside(env):
    return [port for port in range(env.num_ports) if port not in ROWS]


async def expect_rows(check, group, what):
    """ROW_PENDING, ROW_EPOCH and COMMIT_ERROR of the group against the model."""
    seen = {}
    for name, address, want in (("ROW_PENDING", regs.REG_ROW_PENDING, group.pending_bits()),
                                ("ROW_EPOCH", regs.REG_ROW_EPOCH, group.epoch_bits()),
                                ("COMMIT_ERROR", regs.REG_COMMIT_ERROR, group.error_bits())):
        bits = bits_of(await check.read(address))
        check.check(bits == want, f"{what}: {name} bits of rows {ROWS} read {bits}, "
                    f"expected {want}")
        seen[name] = bits
    check.env.log.info("%s: ROW_PENDING %s, ROW_EPOCH %s, COMMIT_ERROR %s of rows %s", what,
                       seen["ROW_PENDING"], seen["ROW_EPOCH"], seen["COMMIT_ERROR"], ROWS)
    return seen


async def commit_row(check, group, row, mode, regions):
    """Write a row's shadows and commit it, expecting COMMIT_ERROR as the checks give."""
    await check.write(regs.REG_ROW_MODE(row), mode)
    await check.write(regs.REG_ROW_REGION(row), pack_regions(regions))
    await check.write(regs.REG_ROW_COMMIT, commit_command(row))
    accepted = group.row_commit(row, mode, regions)
    check.env.log.info("commit: row %d to mode %d regions %s, %s", row, mode, list(regions),
                       "taken" if accepted else "refused by the row checks")
    return accepted


async def commit_column(env, group, column, threshold, quanta):
    await set_column(env, column, threshold, quanta)
    group.column_commit(column, threshold, quanta)


async def sideband_settings(env, rows, cycles=SIDEBAND_SETTLE):
    """(mode, epoch) of the good credit words of each row, after the older words have left."""
    await env.cycles(cycles)
    watch = SettingWatch(env)
    env.credit_tap = watch
    await env.cycles(cycles)
    env.credit_tap = None
    return {row: watch.history[row] for row in rows}


async def follow_split(env, check, group, what):
    """Reset the split ports' adapters with the settings of the model.

    A row whose credit words show another mode or epoch is reported, and its
    adapter and the model then follow the words, so that later checks judge
    each case on its own.
    """
    epochs = bits_of(await env.read_reg(regs.REG_ROW_EPOCH))
    history = await sideband_settings(env, ROWS)
    for index, row in enumerate(ROWS):
        mode, regions = group.setting(row)
        epoch = group.epoch[row]
        adapter = env.adapters[row]
        env.log.info("%s: row %d after the teardown has mode %d regions %s epoch %d, model "
                     "mode %d regions %s epoch %d, ROW_EPOCH %d, sideband %s", what, row,
                     adapter.mode, adapter.region_sizes, adapter.epoch, mode, regions, epoch,
                     epochs[index], history[row])
        seen = history[row]
        check.check(seen == [(mode, epoch)], f"{what}: credit words of row {row} carry mode "
                    f"and epoch {seen}, expected {[(mode, epoch)]}")
        if seen and seen[-1] != (mode, epoch):
            mode, epoch = seen[-1]
            if mode != group.setting(row)[0]:
                regions = [XP_DEPTH // class_count(mode)] * class_count(mode)
                group.active[row] = (mode, regions)
            group.epoch[row] = epoch
        adapter.reconfigure(mode, regions, epoch)
        env.model.set_row_mode(row, mode)
    await wait_bases(env, ROWS, what)


async def wait_bases(env, rows, what, limit=1000):
    start = env.cycle
    while not all(env.adapters[row].based() for row in rows):
        if env.cycle - start > limit:
            env.error(f"{what}: rows {rows} took no base within {limit} link cycles")
            return
        await env.cycles(1)


async def split_group(env, check, group, what):
    await env.set_gangs(0)
    group.split()
    await follow_split(env, check, group, what)


async def form_group(env, group):
    await env.set_gangs(1 << GROUP)
    group.form()


def send_classes(env, sources, outputs):
    """One packet of every class from each source, dropped where its row lacks the class."""
    sent = []
    for src in sources:
        for cls in range(CLASSES):
            for out in outputs:
                packet = env.new_packet(src, 1 << out, cls,
                                        env.rng.randrange(MIN_BYTES, 4 * MIN_BYTES + 1, 4))
                env.offer(packet)
                sent.append(packet)
    return sent


def class_outcomes(env, sent):
    found = {}
    for packet in sent:
        found.setdefault(packet.src, {})[packet.cls] = packet.outcome or "queued"
    return found


async def port_checks(env, group, what):
    """Traffic through the four former lanes as ports, on the settings of the model."""
    partners = outside(env)
    await fill_and_release(env, ROWS, what)
    thresholds = {column: group.threshold(column) for column in ROWS}
    await probe_columns(env, partners[0], thresholds, PORT_PROBES, what)
    sent = send_classes(env, ROWS, partners[:2])
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=12000, statistics=False)
    env.log.info("%s: packets by row and class %s", what, class_outcomes(env, sent))


# Row and column commits to the leader and to members, then a split

ROW_BEFORE_GANG = {LEADER + 3: (MODE_TWO, [64, 64])}
ROW_PENDING_AT_FORM = {LEADER + 2: (MODE_FOUR, [32, 32, 32, 32])}
ROW_GANGED = {LEADER + 1: (MODE_FOUR, [16, 16, 48, 48])}
LEADER_GANGED = (MODE_TWO, [40, 88])
COLUMN_BEFORE_GANG = {LEADER + 3: (3, [0x00, 0x10, 0x20, 0x30])}
COLUMN_GANGED = {
    LEADER: (1, [0x00, 0x11, 0x22, 0x33]),
    LEADER + 1: (2, [0x00, 0x05, 0x06, 0x07]),
}

# Errored probes into the gang of 3, 2 and 1 beats, which part the leader's threshold
# from the member's
GANG_PROBES = (MAX_WORDS, 2 * LANES, LANES)


@cocotb.test()
async def test_split_settings(dut):
    env = FabricEnv(dut, seed=3901, credit_delay=8, cycle_limit=200000)
    env.stats_every_port = True
    await env.start()
    check = Check(env)
    group = GroupModel()

    # Give the last member row and column settings of their own as ports
    for row, (mode, regions) in ROW_BEFORE_GANG.items():
        await drain_row(env, row, mode, regions)
        group.row_commit(row, mode, regions)
        group.drain(row)
    for column, (threshold, quanta) in COLUMN_BEFORE_GANG.items():
        await commit_column(env, group, column, threshold, quanta)

    # Leave a commit of another member pending across the gang switch
    for row, (mode, regions) in ROW_PENDING_AT_FORM.items():
        await commit_row(check, group, row, mode, regions)
    await expect_rows(check, group, "as ports")

    await form_group(env, group)
    await expect_rows(check, group, "ganged")

    # Commit a member row while ganged, held until the split
    for row, (mode, regions) in ROW_GANGED.items():
        await commit_row(check, group, row, mode, regions)
    await expect_rows(check, group, "member row committed while ganged")

    # Commit the leader row through a drain of the gang, which leaves the members pending
    what = "leader row committed while ganged"
    drain = RowDrain(env, LEADER, *LEADER_GANGED)
    await drain.check_epoch()
    await drain.stop()
    await drain.write_commit()
    group.row_commit(LEADER, *LEADER_GANGED)
    await expect_rows(check, group, f"{what}, before the drain")
    await drain.start()
    await drain.wait()
    group.drain(LEADER)
    drain.reset_adapter()
    await drain.wait_base()
    await drain.resume()
    await expect_rows(check, group, what)

    # Commit the leader column and a member column while ganged
    for column, (threshold, quanta) in COLUMN_GANGED.items():
        await commit_column(env, group, column, threshold, quanta)
    pending = await check.read(regs.REG_COL_PENDING)
    check.check(pending == 0, f"column commits while ganged: COL_PENDING reads {pending:#x}")

    # Run the gang on the leader's settings
    what = "ganged after the commits"
    history = await sideband_settings(env, ROWS)
    want = [(LEADER_GANGED[0], group.epoch[LEADER])]
    for row in ROWS:
        check.check(history[row] == want, f"{what}: credit words of row {row} carry mode and "
                    f"epoch {history[row]}, expected {want}")
    await probe_columns(env, LEADER, {LEADER: group.threshold(LEADER)}, GANG_PROBES, what)
    sent = send_classes(env, [LEADER], outside(env)[:2])
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000, statistics=False)
    env.log.info("%s: packets of the gang by class %s", what, class_outcomes(env, sent))

    # Split, and run the four ports on their own settings
    what = "split after the commits"
    await split_group(env, check, group, what)
    await expect_rows(check, group, what)
    written = {LEADER: LEADER_GANGED, **ROW_BEFORE_GANG, **ROW_PENDING_AT_FORM, **ROW_GANGED}
    columns_now = {column: group.columns[column] for column in ROWS}
    await check_shadows(check, written, columns_now, what)
    await port_checks(env, group, what)

    # Disable a former member input and output, whose own enable bits apply again
    what = "own enables after the split"
    stopped_input, stopped_output = LEADER + 3, LEADER + 2
    await env.write_enables(env.model.in_enable & ~(1 << stopped_input),
                            env.model.out_enable & ~(1 << stopped_output))
    sent = []
    for src in ROWS:
        for out in (stopped_output, outside(env)[0]):
            packet = env.new_packet(src, 1 << out, 0, MIN_BYTES)
            env.offer(packet)
            sent.append(packet)
    await env.drain(limit=8000, statistics=False)
    env.log.info("%s: input %d and output %d disabled, packets by (input, output) %s", what,
                 stopped_input, stopped_output,
                 {(packet.src, packet.outputs(env.num_ports)[0]): packet.outcome
                  for packet in sent})
    await env.drain(limit=8000)
    env.log.info("split settings: %d register checks, %d failed", check.checks, check.failures)
    env.finish()


# Member row commit on each cycle around the split

# Settings that each member row takes in turn
ROUND_SETTINGS = {
    LEADER + 1: [(MODE_TWO, [48, 80]), DEFAULT_ROW],
    LEADER + 2: [(MODE_FOUR, [20, 36, 36, 36]), DEFAULT_ROW],
    LEADER + 3: [(MODE_TWO, [100, 28]), (MODE_FOUR, [32, 32, 32, 32])],
}

# Write edges of ROW_COMMIT against the first edge on which a GANG_STATUS read would
# show the split
AROUND_SWITCH = (-6, -5, -4, -3, -2, -1, 0, 1)

# A commit whose access completes in the cycle of the switch is merged into the
# split, and one a cycle later stays pending. GANG_STATUS shows the split from
# the cycle after the switch, but whether a read returns the state of its setup
# cycle or of its access cycle is not specified. The switch cycle is therefore
# the edge before the first read that shows the split, or the one before that,
# and a commit written on the edge just before that read may go either way.
FREE_BEFORE = 1


def group_switched(status):
    active = (status >> GROUP) & 1
    pending = (status >> (STATUS_PENDING_SHIFT + GROUP)) & 1
    return not active and not pending


async def hold_for_switch(env):
    """Stop the group's traffic, disable its ports and let every link settle."""
    bits = GROUP_BITS
    env.model.held_mask = bits
    env.held_rows = set(ROWS)
    start = env.cycle
    while not env._rows_quiet(set(ROWS)):
        if env.cycle - start > 8000:
            env.error(f"rows {ROWS} not quiet within 8000 link cycles before the split")
            break
        await env.cycles(1)
    await env.write_enables(env.model.in_enable & ~bits, env.model.out_enable & ~bits)
    await env._settle_links(2000)


async def release_after_switch(env):
    await env.wait_gangs()
    await env.write_enables(env.model.in_enable | GROUP_BITS, env.model.out_enable | GROUP_BITS)
    env.model.held_mask = 0
    env.held_rows = set()
    for adapter in env.adapters:
        adapter.blocked = False


async def split_with_commit(env, row, offset, phase=0):
    """Commit the split and write ROW_COMMIT of `row` `offset` edges after it.

    GANG_STATUS is read back to back before and after the write. Without an
    offset the write follows the first read that shows the split, `phase`
    idle edges after the commit giving the parity of the reads. Returns
    PSLVERR of the write, its edge and the reads as (edge, switched), all
    counted from the commit.
    """

    async def steps(bus):
        await bus.transfer(REG_GANG, 0)
        _, _, committed = await bus.transfer(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        reads = []
        written = error = None
        if offset is not None:
            await bus.idle(offset % 2)
            while bus.edge + 2 < committed + offset:
                status, _, edge = await bus.transfer(REG_GANG_STATUS)
                reads.append((edge - committed, group_switched(status)))
            _, error, written = await bus.transfer(regs.REG_ROW_COMMIT, commit_command(row))
        else:
            await bus.idle(phase)
        while bus.edge - committed < SWITCH_LIMIT:
            status, _, edge = await bus.transfer(REG_GANG_STATUS)
            reads.append((edge - committed, group_switched(status)))
            if group_switched(status):
                break
        if written is None:
            _, error, written = await bus.transfer(regs.REG_ROW_COMMIT, commit_command(row))
        return error, written - committed, reads

    error, written, reads = await timed_sequence(env, steps)
    env.gang_target = 0
    env.model.pending = {GROUP}
    env.feeding = True
    return error, written, reads


def switch_bounds(reads):
    """First edge on which a read can show the split, as (lowest, highest)."""
    low = max((edge + 1 for edge, switched in reads if not switched), default=1)
    high = min((edge for edge, switched in reads if switched), default=None)
    return low, high


class SwitchCases:
    """One split per case, with a member row commit written on a chosen edge."""

    def __init__(self, env, check, group):
        self.env = env
        self.check = check
        self.group = group
        self.cases = []
        self.count = 0

    def bounds(self):
        """Switch edge bounds from every case, taken together when they agree."""
        lows, highs = zip(*[case["bounds"] for case in self.cases])
        low = max(lows)
        high = min(high for high in highs if high is not None)
        return (low, high) if low <= high else None

    async def run(self, offset=None, phase=0):
        env = self.env
        group = self.group
        row = MEMBERS[self.count % len(MEMBERS)]
        choices = ROUND_SETTINGS[row]
        mode, regions = choices[0] if group.active[row] != choices[0] else choices[1]
        old = group.active[row]
        self.count += 1
        if not group.ganged:
            await form_group(env, group)

        # Write the member's shadows while ganged, then split with the commit near the switch
        await env.write_reg(regs.REG_ROW_MODE(row), mode)
        await env.write_reg(regs.REG_ROW_REGION(row), pack_regions(regions))
        await hold_for_switch(env)
        error, written, reads = await split_with_commit(env, row, offset, phase)
        await release_after_switch(env)
        low, high = switch_bounds(reads)
        what = f"commit to row {row} at edge {written} of the split"
        self.check.check(not error, f"{what}: PSLVERR {error}")

        # Find where the commit went from ROW_PENDING and the credit words
        pending = (await env.read_reg(regs.REG_ROW_PENDING) >> row) & 1
        applied = not pending
        if applied:
            group.row_commit(row, mode, regions)
            group.split()
        else:
            group.split()
            group.row_commit(row, mode, regions)
        await follow_split(env, self.check, group, what)
        await expect_rows(self.check, group, what)
        env.log.info("split: %s, reads show the switch from edge %d to %s, commit %s", what,
                     low, high, "applied at the split" if applied else "pending")

        # Pass traffic of every class, then apply a pending commit by a drain of the row
        sent = send_classes(env, [row], outside(env)[:1])
        send_pairs(env, [row, outside(env)[0]], [row, outside(env)[1]])
        await env.drain(limit=8000, statistics=False)
        env.log.info("%s: packets by class %s", what, class_outcomes(env, sent)[row])
        if not applied:
            drain = RowDrain(env, row, mode, regions, commit=False)
            await drain.stop()
            await drain.start()
            await drain.wait()
            group.drain(row)
            drain.reset_adapter()
            await drain.wait_base()
            await drain.resume()
            await expect_rows(self.check, group, f"{what}, after the row's own drain")
            history = await sideband_settings(env, [row])
            self.check.check(history[row] == [(mode, group.epoch[row])],
                             f"{what}: credit words after the drain carry mode and epoch "
                             f"{history[row]}, expected {[(mode, group.epoch[row])]}")
        self.cases.append({"row": row, "written": written, "bounds": (low, high),
                           "applied": applied, "old": old, "new": (mode, regions)})

    def judge(self):
        """Check each outcome against the switch edge that the reads give."""
        env = self.env
        together = self.bounds()
        if together is None:
            env.log.info("split: the reads of the cases disagree on the switch edge, so each "
                         "case is judged by its own reads")
        for case in self.cases:
            low, high = together or case["bounds"]
            written = case["written"]
            if high is not None and written >= high:
                want = False
            elif written <= low - 1 - FREE_BEFORE:
                want = True
            else:
                want = None
            seen = case["applied"]
            verdict = {True: "applied at the split", False: "pending", None: "either way"}
            env.log.info("split: row %d commit at edge %d, switch shown from edge %d to %s, "
                         "expected %s, seen %s", case["row"], written, low, high, verdict[want],
                         verdict[seen])
            if want is not None and seen != want:
                env.error(f"row {case['row']} commit written at edge {written} of the split, "
                          f"switch shown from edge {low} to {high}: {verdict[seen]}, expected "
                          f"{verdict[want]}")

        # Expect one boundary between the commits taken at the split and the later ones
        ordered = sorted(self.cases, key=lambda case: case["written"])
        last_applied = max((case["written"] for case in ordered if case["applied"]),
                           default=None)
        first_pending = min((case["written"] for case in ordered if not case["applied"]),
                            default=None)
        env.log.info("split: last commit applied at the split at edge %s, first left pending "
                     "at edge %s", last_applied, first_pending)
        if None not in (last_applied, first_pending) and last_applied >= first_pending:
            env.error(f"commits around the split have no single boundary: applied at edge "
                      f"{last_applied}, pending at edge {first_pending}")
        if last_applied is None or first_pending is None:
            env.error("commits around the split do not reach both outcomes")


@cocotb.test()
async def test_split_commit_edge(dut):
    env = FabricEnv(dut, seed=3902, credit_delay=8, cycle_limit=300000)
    await env.start()
    check = Check(env)
    group = GroupModel()
    cases = SwitchCases(env, check, group)

    # Find the switch edge from two splits whose reads fall on either parity
    for phase in (0, 1):
        await cases.run(phase=phase)
    bounds = cases.bounds()
    if bounds is None:
        env.error(f"reads of GANG_STATUS disagree on the switch edge: "
                  f"{[case['bounds'] for case in cases.cases]}")
        bounds = cases.cases[0]["bounds"]
    switch = bounds[1]
    env.log.info("split: GANG_STATUS shows the split from edge %d to %d after the commit",
                 *bounds)

    # Write the member commit on each edge around it
    for offset in AROUND_SWITCH:
        edge = switch + offset
        if edge < 4:
            env.error(f"switch edge {switch} leaves no room for a commit {offset} edges from it")
            continue
        await cases.run(offset=edge)
    cases.judge()
    await env.drain(limit=8000)
    env.log.info("split edge: %d splits, %d register checks, %d failed", len(cases.cases),
                 check.checks, check.failures)
    env.finish()


# Refused and held commits while ganged

REFUSED = {
    LEADER + 1: (MODE_RESERVED, [XP_DEPTH]),
    LEADER + 2: (MODE_TWO, [100, 40]),
    LEADER + 3: (MODE_TWO, [8, 120]),
}
REFUSED_QUANTA = [0x28, 0x28, 0x00, 0x28]

# A member commit whose shadow fails the checks by the split, and a leader commit
# that no drain applies before the split
LATE_REFUSED = LEADER + 1
LATE_SETTING = (MODE_TWO, [64, 64])
LEADER_HELD = (MODE_TWO, [48, 80])


@cocotb.test()
async def test_split_refused_commit(dut):
    env = FabricEnv(dut, seed=3903, credit_delay=8, cycle_limit=200000)
    env.stats_every_port = True
    await env.start()
    check = Check(env)
    group = GroupModel()
    await form_group(env, group)

    # Commit settings that the row checks refuse, each seen at once
    for row, (mode, regions) in REFUSED.items():
        await commit_row(check, group, row, mode, regions)
        await expect_rows(check, group, f"refused commit to row {row} while ganged")

    # Commit a zero quantum to a member column, refused with PSLVERR
    column = LEADER + 2
    await check.write(regs.REG_COL_MODE(column), column_mode(2))
    await check.write(regs.REG_COL_QUANTA(column), quanta_value(REFUSED_QUANTA))
    await check.write(regs.REG_COL_COMMIT, commit_command(column), refused=True)
    env.log.info("refused: row commits to %s and a column commit to %d refused while ganged",
                 list(REFUSED), column)

    # Commit a member validly, then rewrite its shadow with a reserved mode
    row = LATE_REFUSED
    await check.write(regs.REG_COMMIT_ERROR, 1 << row)
    group.refused.discard(row)
    await commit_row(check, group, row, *LATE_SETTING)
    await check.write(regs.REG_ROW_MODE(row), MODE_RESERVED)
    group.rewrite_shadow(row, MODE_RESERVED, LATE_SETTING[1])
    await expect_rows(check, group, f"row {row} committed, then its shadow refused")

    # Commit the leader, with no drain of the gang before the split
    await commit_row(check, group, LEADER, *LEADER_HELD)
    await expect_rows(check, group, "leader committed while ganged")

    # Split, and expect the members on their own settings with the errors shown
    what = "split after refused commits"
    await split_group(env, check, group, what)
    await expect_rows(check, group, what)
    await port_checks(env, group, what)

    # Apply the leader's held commit by a drain of its own row
    what = "leader drained after the split"
    await drain_row(env, LEADER, *LEADER_HELD, commit=False)
    group.drain(LEADER)
    await expect_rows(check, group, what)
    sent = send_classes(env, [LEADER], outside(env)[:2])
    await env.drain(limit=8000, statistics=False)
    env.log.info("%s: packets by class %s", what, class_outcomes(env, sent)[LEADER])

    # Clear the errors
    await check.write(regs.REG_COMMIT_ERROR, GROUP_BITS)
    group.refused = set()
    await expect_rows(check, group, "errors cleared")
    await env.drain(limit=8000)
    env.log.info("refused commits: %d register checks, %d failed", check.checks, check.failures)
    env.finish()
