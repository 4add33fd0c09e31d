"""Gang commit and split of one group while the other ports run at full load."""

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from drain import RowDrain, command
from fabric_env import FabricEnv, knob
from gang import LANES, REG_GANG, REG_GANG_STATUS, STATUS_ACTIVE_MASK, STATUS_PENDING_SHIFT
from mcq_defs import MAX_BYTES, MIN_BYTES
from mcq_regs import regs
from model import CREDIT_REFUSED, DELIVER, DROP_PROTOCOL
from scoreboard import DELIVERED
from test_gang_contain import transfer
from traffic import flush_queues, send_first, stream, wait_accepted

GROUP = 1
GLOBAL_PENDING_GANG = 1 << 1

# Link cycles around the switch in which a probe's header may meet either state, as
# around a port enable write
RACE = 32

# Probes around the switch, from before the release of the drain that holds it
PROBE_SPACING = 6
PROBES_BEFORE = 48
PROBES_AFTER = 320
SETTLE = 600


def group_rows(group):
    return list(range(LANES * group, LANES * group + LANES))


def group_bits(group):
    return 0xF << (LANES * group)


async def read_status(env):
    status = await env.read_reg(REG_GANG_STATUS)
    return status & STATUS_ACTIVE_MASK, (status >> STATUS_PENDING_SHIFT) & STATUS_ACTIVE_MASK


async def expect_status(env, active, pending, what):
    seen_active, seen_pending = await read_status(env)
    global_pending = await env.read_reg(regs.REG_GLOBAL_PENDING)
    want_global = GLOBAL_PENDING_GANG if pending else 0
    env.log.info("%s: GANG_STATUS active %#x pending %#x, GLOBAL_PENDING %#x", what,
                 seen_active, seen_pending, global_pending)
    if (seen_active, seen_pending) != (active, pending):
        env.error(f"{what}: GANG_STATUS shows active {seen_active:#x} pending {seen_pending:#x}, "
                  f"expected {active:#x} and {pending:#x}")
    if global_pending != want_global:
        env.error(f"{what}: GLOBAL_PENDING reads {global_pending:#x}, expected {want_global:#x}")


async def commit(env, value):
    await env.write_reg(REG_GANG, value)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)


def group_quiet(env, rows):
    """Nothing queued from or for the group, nothing of its rows on a link or uncounted,
    nothing left for its columns."""
    bits = sum(1 << row for row in rows)
    for adapter in env.adapters + list(env.gang_adapters.values()):
        if any(packet.src in rows or packet.mask & bits
               for queue in adapter.voqs.values() for packet in queue):
            return False
    for row in rows:
        if env.inflight[row] or not env.sources[row].idle() or not env.sender(row).settled():
            return False
    for (_, port, _), flow in env.scoreboard.flows.items():
        if port in rows and any(env.scoreboard.outcome_at(packet, port) in DELIVERED
                                for packet in flow):
            return False
    return not any(adapter.sizes[column][cls] for adapter in env.adapters for column in rows
                   for cls in range(adapter.classes))


async def wait_group_quiet(env, rows, limit=8000):
    start = env.cycle
    while not group_quiet(env, rows):
        if env.cycle - start > limit:
            env.error(f"rows {rows} not quiet within {limit} link cycles")
            return
        await RisingEdge(env.dut.link_clk)


class Probes:
    """Single-word packets that name the group, sent at chosen cycles around its switch.

    Each probe is charged as the switched group would take it and left free until
    the switch time is known. A probe whose mask is illegal in the new state is a
    protocol drop whatever the timing. The masks name only the group, so that only
    probes share its crosspoints and a dropped probe's charge can be returned later.
    """

    def __init__(self, env, sources, masks, ganged_after):
        self.env = env
        self.sources = sources
        self.masks = masks
        self.ganged_after = ganged_after
        self.sent = []

    def legal_after(self, mask):
        leader = LANES * GROUP
        return not (self.ganged_after and mask & (0xE << leader))

    def charge_after(self, packet):
        leader = LANES * GROUP
        columns = []
        for port in packet.outputs(self.env.num_ports):
            if self.ganged_after and port == leader:
                columns += [(leader + lane, 1) for lane in range(LANES)]
            else:
                columns.append((port, 1))
        return columns

    # Put one probe on a free link, charged now for a delivery under the new state
    # The port's adapter is stopped meanwhile, because it refills its link in the
    # same cycle that the link takes its next packet.
    async def send(self, index):
        env = self.env
        src = self.sources[index % len(self.sources)]
        mask = self.masks[index % len(self.masks)]
        adapter = env.adapters[src]
        adapter.stopped = True
        while env.sources[src].count():
            await RisingEdge(env.dut.link_clk)
        adapter.stopped = False
        packet = env.new_packet(src, mask, 0, MIN_BYTES)
        packet.sent_cycle = env.cycle
        if self.legal_after(mask):
            packet.outcome = CREDIT_REFUSED
            packet.charge = 1
            env.adapters[src].take(0, self.charge_after(packet))
        else:
            packet.outcome = DROP_PROTOCOL
            packet.charge = 0
        env.scoreboard.expect(packet)
        env.inflight[src].append(packet)
        env.sources[src].send_nowait(AxiStreamFrame(tdata=list(packet.words),
                                                    tuser=list(packet.tuser)))
        self.sent.append(packet)

    async def run(self, count):
        for index in range(count):
            await self.send(index)
            await self.env.cycles(PROBE_SPACING)

    # Decide each probe from its arrival against the switch and what reached the output
    def resolve(self, pending_until, switched_from):
        env = self.env
        leader = LANES * GROUP
        counts = {"dropped": 0, "delivered": 0, "either way": 0}
        for packet in self.sent:
            if packet.outcome == DROP_PROTOCOL:
                continue
            arrived = packet.in_cycle
            delivered = bool(packet.delivered)
            if arrived is None:
                env.error(f"probe {packet.ident} never accepted at input {packet.src}")
                continue
            if arrived < pending_until - RACE:
                window = "dropped"
            elif arrived > switched_from + RACE:
                window = "delivered"
            else:
                window = "either way"
            counts[window] += 1
            if window == "dropped" and delivered:
                env.error(f"probe {packet.ident} accepted at link cycle {arrived}, before the "
                          f"switch at {pending_until} to {switched_from}, was delivered")
            if window == "delivered" and not delivered:
                env.error(f"probe {packet.ident} accepted at link cycle {arrived}, after the "
                          f"switch at {pending_until} to {switched_from}, was not delivered")
            if delivered:
                packet.outcome = DELIVER
                if self.ganged_after and (packet.mask >> leader) & 1:
                    packet.gang_outputs = frozenset([leader])
                continue

            # Return the charge of a dropped probe, which only probes share
            packet.outcome = DROP_PROTOCOL
            adapter = env.adapters[packet.src]
            for column, words in self.charge_after(packet):
                adapter.sizes[column][0].remove(words)
                adapter.free[column][0] += words
        env.log.info("probes: %d sent, by arrival against the switch %s, %d delivered in all",
                     len(self.sent), counts,
                     sum(1 for packet in self.sent if packet.delivered))
        return counts


class StatusPoll:
    """Reads GANG_STATUS back to back until the group shows its new state."""

    def __init__(self, env, target):
        self.env = env
        self.target = target
        self.pending_until = None
        self.switched_from = None

    async def run(self, limit=4000):
        env = self.env
        start = env.cycle
        while env.cycle - start < limit:
            before = env.cycle
            active, pending = await read_status(env)
            if (pending >> GROUP) & 1 or ((active >> GROUP) & 1) != self.target:
                self.pending_until = before
                continue
            self.switched_from = env.cycle
            self.follow_sets()
            return
        env.error(f"group {GROUP} not switched within {limit} link cycles of the release")

    # Let the set check follow the switch as soon as it shows
    # After a split, a probe is a port packet whose count can come home before the
    # testbench follows the switch, and it must not be taken for one lane of a set.
    def follow_sets(self):
        env = self.env
        if env.tracker.open_sets():
            env.error(f"gang switch with sets still open: {env.tracker.open_sets()}")
        env.tracker.clear()
        if self.target:
            env.model.gangs = env.model.gangs | {GROUP}
        else:
            env.model.gangs = env.model.gangs - {GROUP}


async def hold_in_drain(env, leader, members_follow):
    """Drain the group's leader row and keep it held, which keeps the group from switching."""
    drain = RowDrain(env, leader, commit=False)
    await drain.check_epoch()
    await drain.stop()
    await drain.start()
    await drain.wait()
    status = await env.read_reg(regs.REG_DRAIN_STATUS)
    want = group_bits(GROUP) if members_follow else 1 << leader
    if status & group_bits(GROUP) != want:
        env.error(f"DRAIN_STATUS reads {status:#x} with row {leader} drained, expected bits "
                  f"{want:#x} of the group")
    return drain


async def probe_pending(env, sources, masks):
    """Send one header for each mask from the sources in turn, each a protocol drop."""
    dropped = []
    for index, mask in enumerate(masks):
        packet = env.new_packet(sources[index % len(sources)], mask, 0, MIN_BYTES)
        send_first(env, packet)
        dropped.append(packet)
    await wait_accepted(env, dropped)
    for packet in dropped:
        if packet.outcome != DROP_PROTOCOL:
            env.error(f"probe {packet.ident} with mask {packet.mask:#x} predicted "
                      f"{packet.outcome} while the group is pending")


async def change_group(env, target, pending_masks, racing_masks):
    """Gang (target 1) or split (target 0) the group with the others loaded, probing it."""
    leader = LANES * GROUP
    rows = group_rows(GROUP)
    groups = (1 << (env.num_ports // LANES)) - 1
    old = 1 - target
    others = [port for port in range(env.num_ports) if port not in rows]
    what = "gang" if target else "split"
    await wait_group_quiet(env, rows)

    # Hold the leader row in a drain from before the commit until the probes start
    drain = await hold_in_drain(env, leader, members_follow=bool(old))
    await expect_status(env, old << GROUP, 0, f"{what}: before the commit")

    # Check that a write alone changes nothing, and that reserved bits read zero
    await env.write_reg(REG_GANG, 0xFFFFFFFF)
    seen = await env.read_reg(REG_GANG)
    if seen != groups:
        env.error(f"GANG reads {seen:#x} after writing every bit, expected {groups:#x}")
    await env.write_reg(REG_GANG, target << GROUP)
    await env.cycles(16)
    await expect_status(env, old << GROUP, 0, f"{what}: GANG written, not committed")

    # Commit, take it back, and commit again
    await commit(env, target << GROUP)
    env.gang_target = target << GROUP
    env.model.pending = {GROUP}
    await expect_status(env, old << GROUP, 1 << GROUP, f"{what}: committed")
    await commit(env, old << GROUP)
    env.model.pending = set()
    await expect_status(env, old << GROUP, 0, f"{what}: committed back to the current state")
    await commit(env, target << GROUP)
    env.model.pending = {GROUP}
    await expect_status(env, old << GROUP, 1 << GROUP, f"{what}: committed again")
    seen = await env.read_reg(REG_GANG)
    if seen != target << GROUP:
        env.error(f"GANG reads {seen:#x} after the commit, expected {target << GROUP:#x}")

    # Send probes naming the group while it is pending, each a protocol drop
    await probe_pending(env, others, pending_masks)
    await env.cycles(knob("MCQ_GANG_HOLD", 300))
    await expect_status(env, old << GROUP, 1 << GROUP, f"{what}: pending with row {leader} held")

    # Release the drain with probes running, and time the switch
    # The group's egress lanes are held until the testbench follows the switch, so that
    # no frame reaches a monitor of the old state.
    for lane in rows:
        env.sinks[lane].pause = True
    probes = Probes(env, others, racing_masks, ganged_after=bool(target))
    count = (PROBES_BEFORE + PROBES_AFTER) // PROBE_SPACING
    sender = cocotb.start_soon(probes.run(count))
    await env.cycles(PROBES_BEFORE)
    drain.reset_adapter()
    await drain.wait_base()
    poll = StatusPoll(env, target)
    poll.pending_until = env.cycle
    await drain.resume()
    await poll.run()
    env.log.info("%s: group %d switched between link cycles %s and %s", what, GROUP,
                 poll.pending_until, poll.switched_from)
    await sender
    await env.wait_gangs()
    await expect_status(env, target << GROUP, 0, f"{what}: switched")
    for lane in rows:
        env.sinks[lane].pause = False

    # Let every probe arrive, then decide each one
    await env.cycles(SETTLE)
    if poll.switched_from is not None:
        counts = probes.resolve(poll.pending_until, poll.switched_from)
        if not counts["dropped"] or not counts["delivered"]:
            env.error(f"{what}: probes {counts} do not reach both sides of the switch")
    return drain


async def check_member_view(env):
    """Member positions of the epoch, and a drain naming a member refused."""
    leader = LANES * GROUP
    epochs = await env.read_reg(regs.REG_ROW_EPOCH)
    bits = [(epochs >> row) & 1 for row in group_rows(GROUP)]
    if len(set(bits)) != 1:
        env.error(f"ROW_EPOCH bits of the gang read {bits}, expected the leader's at every row")
    for member in group_rows(GROUP)[1:]:
        before = await env.read_reg(regs.REG_DRAIN_STATUS)
        _, error = await transfer(env, regs.REG_DRAIN_CTRL, command(member))
        await env.cycles(40)
        after = await env.read_reg(regs.REG_DRAIN_STATUS)
        env.log.info("member view: DRAIN_CTRL go naming row %d gives PSLVERR %d, DRAIN_STATUS "
                     "%#x before and %#x after", member, error, before, after)
        if not error:
            env.error(f"DRAIN_CTRL go naming member row {member} completed without PSLVERR")
        if after & group_bits(GROUP):
            env.error(f"DRAIN_STATUS reads {after:#x} after a refused drain of row {member}")
    pending = await env.read_reg(regs.REG_ROW_PENDING)
    if pending & group_bits(GROUP):
        env.error(f"ROW_PENDING reads {pending:#x} with no row commit made")
    env.log.info("member view: rows %d to %d share epoch %d", leader, leader + LANES - 1,
                 bits[0])


def send_through(env, sources, outputs, count=2):
    for src in sources:
        for out in outputs:
            for _ in range(count):
                env.offer(env.new_packet(src, 1 << out, 0,
                                         env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))


async def load_around_group(dut, seed, what):
    """Start the switch and run every port outside the group at full load among themselves.

    Returns the environment, the group's leader, its rows and the other ports, or
    None once the test has failed because no port is outside the group.
    """
    env = FabricEnv(dut, seed=seed, credit_delay=8, cycle_limit=200000)
    await env.start()
    if env.num_ports < 2 * LANES:
        env.error(f"{what}: {env.num_ports} ports leave no port outside group {GROUP}")
        env.finish()
        return None
    leader = LANES * GROUP
    rows = group_rows(GROUP)
    others = [port for port in range(env.num_ports) if port not in rows]
    await expect_status(env, 0, 0, "after reset")

    # Run the other ports at full load for the whole test
    start = env.cycle
    for src in others:
        env.attach(src, stream(env, env.rng, src, others, "random", load=1.0, start=start))
    env.log.info("%s: ports %s at full load among themselves, group %d is ports %s", what,
                 others, GROUP, rows)
    return env, leader, rows, others


@cocotb.test()
async def test_gang_commit_under_load(dut):
    setup = await load_around_group(dut, 3301, "gang commit")
    if setup is None:
        return
    env, leader, rows, others = setup

    # Gang the group, probing with its leader and a member
    await change_group(env, 1, [1 << leader, 1 << (leader + 1),
                                (1 << leader) | (1 << others[0]),
                                (1 << (leader + 3)) | (1 << others[-1])],
                       [1 << leader, 1 << (leader + 1)])
    await check_member_view(env)

    # Send through the gang, both ways
    send_through(env, [leader], others[:4])
    send_through(env, others[:4], [leader])
    await wait_group_quiet(env, rows)
    env.log.info("gang commit: traffic through gang %d done", leader)

    # Split it again, probing with its leader and a member
    await change_group(env, 0, [1 << leader, 1 << (leader + 2),
                                (1 << (leader + 1)) | (1 << others[0]),
                                (1 << leader) | (1 << others[-1])],
                       [1 << leader, 1 << (leader + 2)])
    send_through(env, rows, others[:2], count=1)
    send_through(env, others[:2], rows, count=1)

    # Stop the load and compare everything
    flush_queues(env, others)
    await env.drain(limit=20000)
    env.finish()


class CountedProbes(Probes):
    """Probes charged only where the state that checks their header lets them be written.

    A probe accepted while the group is pending and held in a drain is a protocol drop,
    so its adapter never charges it. A probe sent after the switch is checked under the
    new state and charged as that state takes it. No charge is ever handed back by the
    testbench, so every charge comes home through the switch's own counts or not at all.
    """

    def __init__(self, env, sources, masks, ganged_after):
        super().__init__(env, sources, masks, ganged_after)
        self.switched = False
        self.before_switch = 0

    def legal_after(self, mask):
        return self.switched and super().legal_after(mask)

    async def send(self, index):
        await super().send(index)
        packet = self.sent[-1]
        if packet.outcome != DROP_PROTOCOL:
            self.env.model.stamp(packet)
            packet.outcome = DELIVER

    async def run(self, count, first=0):
        for index in range(first, first + count):
            await self.send(index)
            await self.env.cycles(PROBE_SPACING)

    # Check each probe against the state its header met
    def check(self, what, both_states=True):
        env = self.env
        for position, packet in enumerate(self.sent):
            early = position < self.before_switch
            if packet.in_cycle is None:
                env.error(f"{what}: probe {packet.ident} never accepted at input {packet.src}")
            elif packet.outcome == DROP_PROTOCOL and packet.delivered:
                env.error(f"{what}: probe {packet.ident} with mask {packet.mask:#x}, accepted "
                          f"{'while pending' if early else 'after the switch'}, was delivered")
            elif packet.outcome == DELIVER and not packet.delivered:
                env.error(f"{what}: probe {packet.ident} with mask {packet.mask:#x}, accepted "
                          f"after the switch, was not delivered")
        charged = [packet for packet in self.sent if packet.charge]
        if not both_states:
            env.log.info("%s: %d probes across the switch, %d charged, %d delivered", what,
                         len(self.sent), len(charged),
                         sum(1 for packet in self.sent if packet.delivered))
            return
        env.log.info("%s: %d probes while pending, %d after the switch, %d charged and %d of "
                     "them delivered", what, self.before_switch,
                     len(self.sent) - self.before_switch, len(charged),
                     sum(1 for packet in charged if packet.delivered))
        if not self.before_switch or not charged:
            env.error(f"{what}: probes do not reach both states of the group")


def credit_shortfall(env, rows):
    """Crosspoints of the group's rows and columns whose adapter is not back to full."""
    missing = []
    for adapter in env.adapters:
        columns = range(env.num_ports) if adapter.port in rows else rows
        for column in columns:
            for cls in range(adapter.classes):
                free = adapter.free[column][cls]
                outstanding = len(adapter.sizes[column][cls])
                if free != adapter.region_sizes[cls] or outstanding:
                    missing.append(f"({adapter.port}, {column}) class {cls}: free {free} of "
                                   f"{adapter.region_sizes[cls]}, {outstanding} packets")
    return missing


async def expect_credit_home(env, rows, what, limit=2000):
    start = env.cycle
    while True:
        missing = credit_shortfall(env, rows)
        if not missing:
            env.log.info("%s: every crosspoint of rows and columns %s back to full free space "
                         "after %d link cycles", what, rows, env.cycle - start)
            return
        if env.cycle - start > limit:
            for line in missing[:8]:
                env.error(f"{what}: credit not returned at {line}")
            env.error(f"{what}: {len(missing)} crosspoints short of full free space")
            return
        await RisingEdge(env.dut.link_clk)


async def change_group_counted(env, target, pending_masks, probe_masks):
    """Gang or split the group under load, with probes on both sides of the switch."""
    leader = LANES * GROUP
    rows = group_rows(GROUP)
    old = 1 - target
    others = [port for port in range(env.num_ports) if port not in rows]
    what = "gang" if target else "split"
    await wait_group_quiet(env, rows)

    # Hold the leader row in a drain over the commit
    drain = await hold_in_drain(env, leader, members_follow=bool(old))
    await expect_status(env, old << GROUP, 0, f"{what}: before the commit")
    await commit(env, target << GROUP)
    env.gang_target = target << GROUP
    env.model.pending = {GROUP}
    await expect_status(env, old << GROUP, 1 << GROUP, f"{what}: committed")

    # Send headers naming the group while it is pending
    await probe_pending(env, others, pending_masks)

    # Probe the held group, and let every probe in before the release
    # The group cannot switch before the resume, so each of these headers is checked
    # while the group is pending.
    probes = CountedProbes(env, others, probe_masks, ganged_after=bool(target))
    await probes.run(PROBES_BEFORE // PROBE_SPACING)
    await wait_accepted(env, probes.sent)
    probes.before_switch = len(probes.sent)
    await expect_status(env, old << GROUP, 1 << GROUP, f"{what}: pending with row {leader} held")

    # Release the drain and follow the switch, racing it with headers dropped in both states
    # Only member bits of a forming gang are illegal both while pending and after the switch,
    # so a split is raced by no probe.
    racing_masks = [mask for mask in probe_masks if target and not Probes.legal_after(probes, mask)]
    racing = CountedProbes(env, others, racing_masks, ganged_after=bool(target))
    race = None
    if racing_masks:
        race = cocotb.start_soon(racing.run((PROBES_BEFORE + PROBES_AFTER) // PROBE_SPACING))
    for lane in rows:
        env.sinks[lane].pause = True
    drain.reset_adapter()
    await drain.wait_base()
    poll = StatusPoll(env, target)
    poll.pending_until = env.cycle
    await drain.resume()
    await poll.run()
    env.log.info("%s: group %d switched between link cycles %s and %s", what, GROUP,
                 poll.pending_until, poll.switched_from)
    await env.wait_gangs()
    await expect_status(env, target << GROUP, 0, f"{what}: switched")
    for lane in rows:
        env.sinks[lane].pause = False

    # Probe the group in its new state
    probes.switched = True
    await probes.run(PROBES_AFTER // PROBE_SPACING, first=probes.before_switch)
    if race is not None:
        await race

    # Let the probes resolve, then take the free space from the counts alone
    await env.cycles(SETTLE)
    probes.check(what)
    if racing_masks:
        racing.check(f"{what} race", both_states=False)
    await expect_credit_home(env, rows, f"{what}: probes resolved")


async def cross_group(env, what):
    """Send a packet across every crosspoint of the group's rows and columns."""
    rows = group_rows(GROUP)
    leader = LANES * GROUP
    ganged = GROUP in env.model.gangs
    ports = [port for port in range(env.num_ports) if not (ganged and port in rows[1:])]
    inputs = [leader] if ganged else rows
    first = env.next_ident

    # Send from the group to every output, and from every input into the group
    send_through(env, inputs, ports, count=1)
    send_through(env, [port for port in ports if port not in inputs], inputs, count=1)
    env.log.info("%s: %d packets across the crosspoints of rows and columns %s", what,
                 env.next_ident - first, rows)
    await wait_group_quiet(env, rows, limit=20000)
    await expect_credit_home(env, rows, f"{what}: traffic across the group done")


@cocotb.test()
async def test_gang_commit_no_stranded(dut):
    setup = await load_around_group(dut, 3302, "no stranded probe")
    if setup is None:
        return
    env, leader, rows, others = setup

    # Gang the group, probing its leader and a member, then cross it
    await change_group_counted(env, 1, [1 << leader, 1 << (leader + 1),
                                        (1 << leader) | (1 << others[0])],
                               [1 << leader, 1 << (leader + 1)])
    await cross_group(env, "gang")

    # Split it again, probing its leader and two members, then cross it
    await change_group_counted(env, 0, [1 << leader, 1 << (leader + 2),
                                        (1 << (leader + 3)) | (1 << others[-1])],
                               [1 << leader, 1 << (leader + 2), 1 << (leader + 3)])
    await cross_group(env, "split")

    # Stop the load and compare everything
    flush_queues(env, others)
    await env.drain(limit=20000)
    env.finish()
