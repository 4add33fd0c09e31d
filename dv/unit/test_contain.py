# Drain unit tests

import cocotb
from cocotb.triggers import Timer

from unit_bench import Bench, get

TICK_CYCLES = 1024


class ContainBench(Bench):
    """Drive the drain unit with every row idle and empty."""

    def __init__(self, dut, seed, max_cycles):
        super().__init__(dut, seed, max_cycles)
        self.ports = int(dut.NUM_PORTS.value)

    async def reset(self):
        dut = self.dut
        dut.rst.value = 1
        dut.s_drain_go.value = 0
        dut.s_drain_row.value = 0
        dut.s_drain_discard.value = 0
        dut.s_drain_resume.value = 0
        dut.s_ingress_idle.value = (1 << self.ports) - 1
        dut.s_dep_idle.value = (1 << self.ports) - 1
        dut.s_column_empty.value = (1 << (self.ports * self.ports)) - 1
        dut.cfg_gang_active.value = 0
        dut.cfg_gang_block.value = 0
        dut.s_gang_ack.value = (1 << self.ports) - 1
        dut.s_egress_idle.value = (1 << self.ports) - 1
        dut.s_link_rst.value = 0
        for _ in range(8):
            await self.step()
        dut.rst.value = 0


@cocotb.test()
async def test_tick_period(dut):
    """The head-of-line tick runs from the end of the reset, one every 1,024 cycles."""
    bench = ContainBench(dut, cocotb.RANDOM_SEED, 6 * TICK_CYCLES)
    await bench.start()
    await bench.reset()

    # Record the cycles after the reset in which the tick is high
    ticks = []
    for cycle in range(4 * TICK_CYCLES + 8):
        if int(dut.ctl_hol_tick.value):
            ticks.append(cycle)
        await bench.step()
    bench.log.info("tick: pulses at %s cycles after the reset", ticks)

    # Expect no tick before a full period and then one per period
    if not ticks or ticks[0] < TICK_CYCLES:
        bench.error(f"first tick at {ticks[:1]} cycles after the reset, expected a full "
                    f"period of {TICK_CYCLES} first")
    gaps = [later - earlier for earlier, later in zip(ticks, ticks[1:])]
    if len(ticks) < 3 or any(gap != TICK_CYCLES for gap in gaps):
        bench.error(f"tick gaps {gaps}, expected {TICK_CYCLES} each")
    bench.finish()


@cocotb.test()
async def test_resume_cancels_drain(dut):
    """A resume before the row is empty cancels the drain, with discard or without."""
    bench = ContainBench(dut, cocotb.RANDOM_SEED, 4000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    everything = (1 << (ports * ports)) - 1

    async def command(row, discard=False, resume=False):
        dut.s_drain_go.value = 1
        dut.s_drain_row.value = row
        dut.s_drain_discard.value = int(discard)
        dut.s_drain_resume.value = int(resume)
        await bench.step()
        dut.s_drain_go.value = 0
        dut.s_drain_discard.value = 0
        dut.s_drain_resume.value = 0

    async def expect_quiet(row, cycles, why):
        for _ in range(cycles):
            for name in ("ctl_row_hold", "ctl_row_apply", "evt_drain_done"):
                if (get(getattr(dut, name)) >> row) & 1:
                    bench.error(f"row {row}: {name} high {why}")
                    return
            await bench.step()

    for row, discard in ((1 % ports, True), (2 % ports, False)):
        # Keep one crosspoint of the row busy and start the drain once the
        # empty flags have passed the unit's two reduction stages
        column = bench.rng.randrange(ports)
        dut.s_column_empty.value = everything & ~(1 << (column * ports + row))
        for _ in range(4):
            await bench.step()
        await command(row, discard=discard)
        await expect_quiet(row, 100, "while the row still holds a packet")

        # Resume before the row empties, then let it empty
        await command(row, resume=True)
        await bench.step()
        if (get(dut.ctl_row_discard) >> row) & 1:
            bench.error(f"row {row}: discard still high after the resume")
        dut.s_column_empty.value = everything
        await expect_quiet(row, 200, "after the resume cancelled the drain")
        bench.log.info("resume: row %d drain%s cancelled with crosspoint %d busy", row,
                       " with discard" if discard else "", column)

    # Expect a later drain of the same row to end normally
    row = 2 % ports
    await command(row)
    ended = False
    for _ in range(400):
        if (get(dut.evt_drain_done) >> row) & 1:
            ended = True
            break
        await bench.step()
    if not ended:
        bench.error(f"row {row}: drain of an empty row did not end within 400 cycles")
    bench.finish()


# Gang switch and gang drain

LANES = 4
WINDOW = 32
# Sampling stages of the unit's terms, the most a switch or an apply may come
# after the end of its window
LAG = 4


def group_rows(group):
    return range(LANES * group, LANES * group + LANES)


class GangBench(ContainBench):
    """Drive the gang terms of the unit like a configuration block and check the switch rule.

    The bench holds the state of every term, applies commands, and answers a
    switch as the register block does: the group's state flips and its change
    stops being pending in the next cycle. Its model of the rule tracks, per
    group, the first cycle since which every term of the group has held, and
    each switch must come between WINDOW and WINDOW + LAG cycles after it.
    """

    def __init__(self, dut, seed, max_cycles):
        super().__init__(dut, seed, max_cycles)
        self.groups = self.ports // LANES
        self.busy = set()
        self.ingress_busy = set()
        self.dep_busy = set()
        self.ack_low = set()
        self.active = set()
        self.pending = set()
        self.draining = set()
        self.command = None
        self.link_reset = False
        self.since = [None] * self.groups
        self.late = [False] * self.groups
        self.switches = []
        self.out = {}

    async def reset(self):
        await super().reset()
        await self.tick()

    def member(self, row):
        return row // LANES in self.active and row % LANES != 0

    def group_ok(self, group):
        """The switch rule of one group on the terms driven in this cycle."""
        rows = set(group_rows(group))
        if group not in self.pending or self.ack_low or self.link_reset:
            return False
        if rows & (self.ingress_busy | self.dep_busy | self.draining):
            return False
        if any(row in rows or column in rows for row, column in self.busy):
            return False
        return not (self.command and self.command[0] in rows)

    def drive(self):
        dut = self.dut
        ports = self.ports
        everything = (1 << ports) - 1
        column_empty = (1 << (ports * ports)) - 1
        for row, column in self.busy:
            column_empty &= ~(1 << (column * ports + row))
        dut.s_column_empty.value = column_empty
        dut.s_ingress_idle.value = everything & ~sum(1 << row for row in self.ingress_busy)
        dut.s_dep_idle.value = everything & ~sum(1 << row for row in self.dep_busy)
        dut.s_gang_ack.value = everything & ~sum(1 << row for row in self.ack_low)
        dut.cfg_gang_active.value = sum(1 << group for group in self.active)
        dut.cfg_gang_block.value = sum(1 << group for group in self.pending)
        dut.s_link_rst.value = int(self.link_reset)
        row, discard, resume = self.command or (0, False, False)
        dut.s_drain_go.value = int(self.command is not None)
        dut.s_drain_row.value = row
        dut.s_drain_discard.value = int(discard)
        dut.s_drain_resume.value = int(resume)

    def go(self, row, discard=False, resume=False):
        self.command = (row, discard, resume)

    async def tick(self):
        ok = [self.group_ok(group) for group in range(self.groups)]
        self.drive()

        # Take the switch after the inputs settle, as the register block takes it at the edge
        await Timer(1, unit="ps")
        switch = get(self.dut.ctl_gang_switch)
        await self.step()

        # Track the drains by their commands, as members of a gang take none
        if self.command:
            row, _, resume = self.command
            if not self.member(row):
                if resume:
                    self.draining.discard(row)
                else:
                    self.draining.add(row)
            self.command = None
        for group in range(self.groups):
            if not ok[group]:
                self.since[group] = None
                self.late[group] = False
            elif self.since[group] is None:
                self.since[group] = self.cycle

        dut = self.dut
        self.out = {name: get(getattr(dut, name)) for name in
                    ("ctl_row_hold", "ctl_row_discard", "ctl_row_apply", "evt_drain_done")}
        self.check_switches(switch)

    def check_switches(self, switch):
        for group in range(self.groups):
            since = self.since[group]
            held = None if since is None else self.cycle - since
            if (switch >> group) & 1:
                if held is None or held < WINDOW:
                    self.error(f"group {group}: switch after {held} cycles of its terms, "
                               f"expected at least {WINDOW}")
                self.switches.append((group, self.cycle, held))
                self.log.info("gang: group %d switched %s at cycle %d, terms held %s cycles",
                              group, "off" if group in self.active else "on", self.cycle, held)
                self.active ^= {group}
                self.pending.discard(group)
            elif held is not None and held > WINDOW + LAG and not self.late[group]:
                self.late[group] = True
                self.error(f"group {group}: no switch after {held} cycles of its terms")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def rows_bits(self, name, rows):
        return [(self.out[name] >> row) & 1 for row in rows]

    async def wait_switch(self, group, count=None, limit=WINDOW + LAG + 40):
        """Wait for a switch of the group, counting those since the count-th switch."""
        count = len(self.switches) if count is None else count
        for _ in range(limit):
            if any(entry[0] == group for entry in self.switches[count:]):
                return next(entry for entry in self.switches[count:] if entry[0] == group)
            await self.tick()
        self.error(f"group {group}: no switch within {limit} cycles")
        return None

    async def join(self, group):
        self.pending.add(group)
        await self.wait_switch(group)
        await self.run(2)


def random_term(bench, group, relevant):
    """A term that the switch of the group must wait for, or one it must not."""
    rows = list(group_rows(group))
    others = [row for row in range(bench.ports) if row not in rows]
    rng = bench.rng
    if relevant:
        kind = rng.choice(["ack", "ingress", "dep", "row crosspoint", "column crosspoint",
                           "block", "drain"])
        if kind == "ack":
            return kind, rng.randrange(bench.ports)
        if kind in ("ingress", "dep", "drain"):
            return kind, rng.choice(rows)
        if kind == "row crosspoint":
            return kind, (rng.choice(rows), rng.randrange(bench.ports))
        if kind == "column crosspoint":
            return kind, (rng.randrange(bench.ports), rng.choice(rows))
        return kind, group
    kind = rng.choice(["ingress", "dep", "crosspoint"])
    if kind == "crosspoint":
        return kind, (rng.choice(others), rng.choice(others))
    return kind, rng.choice(others)


def set_term(bench, term, on):
    kind, where = term
    sets = {"ack": bench.ack_low, "ingress": bench.ingress_busy, "dep": bench.dep_busy}
    if kind in sets:
        (sets[kind].add if on else sets[kind].discard)(where)
    elif kind.endswith("crosspoint"):
        (bench.busy.add if on else bench.busy.discard)(where)
    elif kind == "block":
        (bench.pending.discard if on else bench.pending.add)(where)
    else:
        bench.go(where, resume=not on)


@cocotb.test()
async def test_gang_switch_window(dut):
    """A pending group switches 32 cycles after its rows, columns and every acknowledge settle."""
    bench = GangBench(dut, cocotb.RANDOM_SEED, 40000)
    await bench.start()
    await bench.reset()

    # Join and split every group on quiet terms
    for group in range(bench.groups):
        for _ in range(2):
            await bench.join(group)
    bench.log.info("window: %d quiet switches, terms held %s cycles", len(bench.switches),
                   sorted({entry[2] for entry in bench.switches}))

    # Break a term of the group inside the window, or touch one of another group
    trials = 24 if bench.groups > 1 else 16
    for trial in range(trials):
        group = bench.rng.randrange(bench.groups)
        relevant = bench.groups == 1 or bench.rng.random() < 0.7
        term = random_term(bench, group, relevant)
        ganged = group in bench.active
        bench.log.info("window: trial %d, %s %s during the window of group %d", trial, term[0],
                       term[1], group)
        before = len(bench.switches)
        bench.pending.add(group)
        await bench.run(bench.rng.randrange(WINDOW - 4))
        set_term(bench, term, True)
        await bench.run(bench.rng.randint(1, 6))
        set_term(bench, term, False)
        switch = await bench.wait_switch(group, before)
        if switch:
            bench.log.info("window: trial %d, %s group %d switched with terms held %d cycles "
                           "after %s", trial, "ganged" if ganged else "unganged", group,
                           switch[2], "its own term" if relevant else "a term of another group")

        # Let a drain started by the term end before the next trial
        if bench.draining:
            for row in sorted(bench.draining):
                bench.go(row, resume=True)
                await bench.tick()
        await bench.run(4)

    # Expect the rows of a group held through its window, and no other row
    group = bench.rng.randrange(bench.groups)
    bench.pending.add(group)
    holds = []
    while bench.pending:
        await bench.tick()
        holds.append(bench.out["ctl_row_hold"])
    window_holds = holds[LAG:-1]
    expected = sum(1 << row for row in group_rows(group))
    wrong = [hold for hold in window_holds if hold != expected]
    if wrong:
        bench.error(f"group {group}: row holds {wrong[0]:#x} in the window, expected {expected:#x}")
    await bench.run(2)
    if bench.out["ctl_row_hold"]:
        bench.error(f"row holds {bench.out['ctl_row_hold']:#x} after the switch, expected none")
    bench.log.info("window: group %d rows held for %d of %d window cycles", group,
                   len(window_holds) - len(wrong), len(holds))
    bench.finish()


@cocotb.test()
async def test_gang_switch_waits_for_drain(dut):
    """A group never switches while one of its rows is in a drain, held or not."""
    bench = GangBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()

    for joined in (False, True):
        group = bench.rng.randrange(bench.groups)
        if joined:
            await bench.join(group)
        rows = list(group_rows(group))
        row = rows[0] if joined else bench.rng.choice(rows)

        # Drain a row of the group to its held state, then commit the change
        bench.go(row)
        done = False
        for _ in range(WINDOW + LAG + 40):
            await bench.tick()
            done = done or bool((bench.out["evt_drain_done"] >> row) & 1)
        if not done:
            bench.error(f"row {row}: drain of an empty row did not end")
        bench.pending.add(group)
        before = len(bench.switches)
        await bench.run(3 * WINDOW)
        if len(bench.switches) != before:
            bench.error(f"group {group}: switched with row {row} held by a drain")

        # Resume the row and expect the switch after a full window
        bench.go(row, resume=True)
        await bench.wait_switch(group)
        bench.log.info("drain: group %d %s waited for the drain of row %d", group,
                       "split" if joined else "join", row)
        await bench.run(4)
    bench.finish()


@cocotb.test()
async def test_gang_drain(dut):
    """A drain of a gang's leader holds, discards and applies all four rows together."""
    bench = GangBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()
    group = bench.rng.randrange(bench.groups)
    await bench.join(group)
    rows = list(group_rows(group))
    leader = rows[0]
    others = [row for row in range(bench.ports) if row not in rows]

    for discard in (True, False):
        # Keep one member row busy and drain the leader
        member = bench.rng.choice(rows[1:])
        column = bench.rng.randrange(bench.ports)
        bench.busy.add((member, column))
        await bench.run(LAG)
        bench.go(leader, discard=discard)
        await bench.tick()
        for _ in range(3 * WINDOW):
            await bench.tick()
            discards = bench.rows_bits("ctl_row_discard", rows)
            if discards != [int(discard)] * LANES:
                bench.error(f"gang {leader}: discards {discards} while draining, expected all "
                            f"{int(discard)}")
                break
            for name in ("ctl_row_hold", "ctl_row_apply", "evt_drain_done"):
                if any(bench.rows_bits(name, rows)):
                    bench.error(f"gang {leader}: {name} while member row {member} is busy")
                    break

        # A drain command to a member row changes nothing
        bench.go(bench.rng.choice(rows[1:]), discard=not discard)
        await bench.run(LAG)
        if bench.rows_bits("ctl_row_discard", rows) != [int(discard)] * LANES:
            bench.error(f"gang {leader}: a member drain command changed the discards")

        # Free the member row and expect one hold, one apply and one done
        bench.busy.discard((member, column))
        empty_at = bench.cycle + 1
        hold_at = apply_at = done_at = None
        for _ in range(WINDOW + 3 * LAG):
            await bench.tick()
            holds = bench.rows_bits("ctl_row_hold", rows)
            applies = bench.rows_bits("ctl_row_apply", rows)
            dones = bench.rows_bits("evt_drain_done", rows)
            if len(set(holds)) > 1 or len(set(applies)) > 1:
                bench.error(f"gang {leader}: holds {holds}, applies {applies} differ by row")
            if any(dones[1:]):
                bench.error(f"gang {leader}: drain done reported at a member row")
            if holds[0] and hold_at is None:
                hold_at = bench.cycle
            if applies[0] and apply_at is None:
                apply_at = bench.cycle
            if dones[0] and done_at is None:
                done_at = bench.cycle
            for name in ("ctl_row_hold", "ctl_row_apply"):
                if any(bench.rows_bits(name, others)):
                    bench.error(f"gang {leader}: {name} on a row of another group")
        bench.log.info("gang drain%s: rows empty at %d, hold at %s, apply at %s, done at %s",
                       " with discard" if discard else "", empty_at, hold_at, apply_at, done_at)
        if hold_at is None or hold_at - empty_at > LAG:
            bench.error(f"gang {leader}: hold at {hold_at}, expected within {LAG} cycles of "
                        f"{empty_at}")
        if apply_at is None or not WINDOW <= apply_at - empty_at <= WINDOW + LAG:
            bench.error(f"gang {leader}: apply at {apply_at}, expected {WINDOW} to "
                        f"{WINDOW + LAG} cycles after {empty_at}")
        elif done_at != apply_at + 1:
            bench.error(f"gang {leader}: done at {done_at}, expected the cycle after the apply")
        if any(bench.rows_bits("ctl_row_discard", rows)):
            bench.error(f"gang {leader}: discard still on after the apply")

        # Resume and expect every row released
        bench.go(leader, resume=True)
        await bench.run(2)
        if any(bench.rows_bits("ctl_row_hold", rows)):
            bench.error(f"gang {leader}: rows still held after the resume")
    bench.finish()


# Gang switch around a link reset

def pend_groups(bench, groups):
    """Make the groups pending; return the cycle in which the unit first sees them."""
    bench.pending.update(groups)
    return bench.cycle


async def link_reset(bench, cycles):
    """Hold the link reset input high; return the first cycle in which it is low again."""
    bench.link_reset = True
    await bench.run(cycles)
    bench.link_reset = False
    return bench.cycle


def switch_cycle(entry):
    """The cycle in which a recorded switch was high, as the bench drove it."""
    return entry[1] - 1


def expect_after_fall(bench, groups, count, fell, rose):
    """Check each group's first switch since count against the link reset it waited for."""
    for group in groups:
        entries = [entry for entry in bench.switches[count:] if entry[0] == group]
        if not entries:
            bench.error(f"group {group}: no switch after the link reset fell at cycle {fell}")
            continue
        cycle = switch_cycle(entries[0])
        if rose <= cycle < fell:
            bench.error(f"group {group}: switch at cycle {cycle} with the link reset high from "
                        f"{rose} to {fell - 1}")
        elif cycle - fell < WINDOW:
            bench.error(f"group {group}: switch at cycle {cycle}, {cycle - fell} cycles after "
                        f"the link reset fell at {fell}, expected at least {WINDOW}")
        elif cycle - fell > WINDOW + LAG:
            bench.error(f"group {group}: switch at cycle {cycle}, {cycle - fell} cycles after "
                        f"the link reset fell at {fell}, expected at most {WINDOW + LAG}")
        else:
            bench.log.info("link reset: group %d switched %d cycles after the reset fell",
                           group, cycle - fell)


@cocotb.test()
async def test_gang_switch_link_reset_window(dut):
    """A link reset in a switch window restarts it, so the switch comes 32 cycles after it falls."""
    bench = GangBench(dut, cocotb.RANDOM_SEED, 40000)
    await bench.start()
    await bench.reset()

    # Raise the reset at every offset of the window, up to the cycle of the switch itself
    offsets = list(range(WINDOW + 1))
    bench.rng.shuffle(offsets)
    for offset in offsets:
        group = bench.rng.randrange(bench.groups)
        count = len(bench.switches)
        start = pend_groups(bench, [group])
        await bench.run(offset)
        if any(entry[0] == group for entry in bench.switches[count:]):
            bench.error(f"group {group}: switch {offset} cycles into its window, expected at "
                        f"least {WINDOW}")
        rose = bench.cycle
        fell = await link_reset(bench, bench.rng.randint(1, 6))
        await bench.wait_switch(group, count)
        bench.log.info("link reset: group %d pending at cycle %d, reset from %d to %d", group,
                       start, rose, fell - 1)
        expect_after_fall(bench, [group], count, fell, rose)
        await bench.run(4)
    bench.finish()


@cocotb.test()
async def test_gang_switch_link_reset_held(dut):
    """A link reset held across the point of the switch defers it to 32 cycles after it falls."""
    bench = GangBench(dut, cocotb.RANDOM_SEED, 40000)
    await bench.start()
    await bench.reset()

    for trial in range(12):
        # Pend one group or every group, raising the reset inside the window or before it
        if bench.rng.random() < 0.5:
            groups = [bench.rng.randrange(bench.groups)]
        else:
            groups = list(range(bench.groups))
        count = len(bench.switches)
        early = trial % 3 == 0
        if early:
            rose = bench.cycle
            bench.link_reset = True
            await bench.run(bench.rng.randint(1, 8))
            start = pend_groups(bench, groups)
        else:
            start = pend_groups(bench, groups)
            await bench.run(bench.rng.randrange(WINDOW - 8, WINDOW))
            rose = bench.cycle
            bench.link_reset = True

        # Hold the reset past the cycle in which the switch would have come
        would = start + WINDOW
        held = would + LAG + bench.rng.randint(1, 3 * WINDOW) - bench.cycle
        fell = await link_reset(bench, held)
        if any(entry[0] in groups for entry in bench.switches[count:]):
            bench.error(f"groups {groups}: switch while the link reset was high from {rose} "
                        f"to {fell - 1}")
        bench.log.info("link reset: trial %d, groups %s pending at cycle %d, switch due at %d "
                       "without the reset, reset from %d to %d", trial, groups, start, would,
                       rose, fell - 1)
        for group in groups:
            await bench.wait_switch(group, count)
        expect_after_fall(bench, groups, count, fell, rose)
        await bench.run(4)
    bench.finish()
