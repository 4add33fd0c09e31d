"""Containment of gangs: timeout, drain, disables, ECC, sideband loss, resets and registers."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from adapter import decode_credit
from apb_access import APB_LIMIT, apb_transfer, strobe_mask
from contain import (DISABLE_SETTLE, ENABLE_RACE, HeldSink, classify_disable, column_outstanding,
                     everyone, write_enable)
from drain import RowDrain, command, drain_row
from fabric_env import CHECK_SETTLE, CORE_PERIOD_PS, FabricEnv, knob
from gang import LANES, REG_GANG, REG_GANG_STATUS, STATUS_PENDING_SHIFT, Frame, split
from mcq_defs import D, MAX_BYTES, MIN_BYTES, MODE_ONE, MODE_TWO, XP_DEPTH
from mcq_regs import regs
from model import DELIVER, DRAIN_DISCARD, DROP_DISABLED, DROP_ERROR, ident_of
from stats_model import CORE_PER_LINK, DISABLED, TIMEOUT
from test_contain import link_cycles, set_timeout, wait_for
from test_ecc import arm, expect_cause, expect_disarmed
from test_gang_lanes import link_reset
from test_resets import flush_links
from test_gang_traffic import (ONE_GANG, describe, endpoints, gang_leaders, ganged_env,
                               plain_ports)
from traffic import flush_queues, stream, wait_accepted

TICK = regs.TIMEOUT_TICK
LANE_W = D["LANE_W"]
GLOBAL_PENDING_GANG = 1 << 1


def random_length(env):
    return env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)


def start_load(env, load, length, sources=None, outputs=None, classes=1):
    start = env.cycle
    outputs = endpoints(env) if outputs is None else outputs
    for src in endpoints(env) if sources is None else sources:
        env.attach(src, stream(env, env.rng, src, outputs, "random", load=load, start=start,
                               stop=start + length, classes=classes))


def set_columns_of(env, port):
    """Physical columns of an output: the four lanes of a gang, or the port."""
    return list(range(port, port + LANES)) if env.is_ganged(port) else [port]


def charges_home(env, rows, columns):
    return not any(env.adapters[row].sizes[column][0] for row in rows for column in columns)


# Register walk over GANG and GANG_STATUS

async def transfer(env, address, value=None, strobes=0xF):
    """One APB transfer with the given strobes, returning read data and PSLVERR."""
    data, error, waits, _, _ = await apb_transfer(env, address, value, strobes)
    if waits > APB_LIMIT:
        env.error(f"access to {address:#06x} not ready within {APB_LIMIT} core cycles")
    return data, error


class Check:
    """Register accesses that expect PSLVERR or not, and count what failed."""

    def __init__(self, env):
        self.env = env
        self.checks = 0
        self.failures = 0

    def check(self, condition, text):
        self.checks += 1
        if not condition:
            self.failures += 1
            self.env.error(f"registers: {text}")
        return condition

    async def read(self, address, refused=False):
        data, error = await transfer(self.env, address)
        self.check(error == int(refused), f"read of {address:#06x}: PSLVERR {error}, expected "
                   f"{int(refused)}")
        if refused:
            self.check(data == 0, f"refused read of {address:#06x} returned {data:#010x}")
        return data

    async def write(self, address, value, strobes=0xF, refused=False):
        _, error = await transfer(self.env, address, value, strobes)
        self.check(error == int(refused), f"write of {value:#010x} to {address:#06x} with "
                   f"strobes {strobes:04b}: PSLVERR {error}, expected {int(refused)}")


@cocotb.test()
async def test_gang_registers(dut):
    env = FabricEnv(dut, seed=3601, credit_delay=8, cycle_limit=20000)
    await env.start()
    check = Check(env)
    groups = (1 << (env.num_ports // LANES)) - 1
    env.log.info("registers: GANG has %d group bits at %d ports", env.num_ports // LANES,
                 env.num_ports)

    # Read the reset values
    for address, name in ((REG_GANG, "GANG"), (REG_GANG_STATUS, "GANG_STATUS"),
                          (regs.REG_GLOBAL_PENDING, "GLOBAL_PENDING")):
        seen = await check.read(address)
        check.check(seen == 0, f"{name} reads {seen:#x} after reset, expected 0")

    # Write every bit and byte lane of GANG, and expect only the group bits
    for value, strobes in ((0xFFFFFFFF, 0xF), (0, 0xF), (0xFFFFFFFF, 0x0), (0xFFFFFF00, 0xE),
                           (0x000000FF, 0x1), (0x5A5A5A5A, 0xF)):
        before = await check.read(REG_GANG)
        await check.write(REG_GANG, value, strobes)
        lanes = strobe_mask(strobes)
        want = ((before & ~lanes) | (value & lanes)) & groups
        seen = await check.read(REG_GANG)
        check.check(seen == want, f"GANG reads {seen:#x} after writing {value:#x} with strobes "
                    f"{strobes:04b}, expected {want:#x}")

    # Expect no group to change without a commit
    await env.cycles(64)
    seen = await check.read(REG_GANG_STATUS)
    check.check(seen == 0, f"GANG_STATUS reads {seen:#x} with GANG written and not committed")

    # Expect GANG_STATUS to ignore writes, and unaligned addresses to be refused
    await check.write(REG_GANG_STATUS, 0xFFFFFFFF)
    seen = await check.read(REG_GANG_STATUS)
    check.check(seen == 0, f"GANG_STATUS reads {seen:#x} after a write to it")
    for offset in (1, 2, 3):
        await check.write(REG_GANG + offset, 0xFFFFFFFF, refused=True)
        await check.read(REG_GANG_STATUS + offset, refused=True)

    # Commit GANG at its current state and the timeout, which leave nothing pending
    await check.write(REG_GANG, 0)
    await check.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    seen = await check.read(regs.REG_GLOBAL_PENDING)
    check.check(seen == 0, f"GLOBAL_PENDING reads {seen:#x} after a commit that changes no group")

    # Gang every group and read the state back
    await env.set_gangs(groups)
    seen = await check.read(REG_GANG_STATUS)
    check.check(seen == groups, f"GANG_STATUS reads {seen:#x} with every group ganged")
    seen = await check.read(REG_GANG)
    check.check(seen == groups, f"GANG reads {seen:#x} with every group ganged")
    for src in endpoints(env):
        for out in endpoints(env):
            env.offer(env.new_packet(src, 1 << out, 0, random_length(env)))
    await env.drain(limit=8000)

    # Split them again
    await env.set_gangs(0)
    seen = await check.read(REG_GANG_STATUS)
    check.check(seen == 0, f"GANG_STATUS reads {seen:#x} with every group split")
    for src in endpoints(env):
        for out in endpoints(env):
            env.offer(env.new_packet(src, 1 << out, 0, random_length(env)))
    await env.drain(limit=8000)
    env.log.info("registers: %d checks, %d failed", check.checks, check.failures)
    env.finish()


# Head-of-line timeout

@cocotb.test()
async def test_gang_timeout(dut):
    env = await ganged_env(dut, 3602, ONE_GANG, credit_delay=8, cycle_limit=60000)
    ports = plain_ports(env)
    if len(ports) < 3:
        env.error(f"timeout: {describe(env)} leaves fewer than three ports")
        env.finish()
        return
    ticks = knob("MCQ_TIMEOUT_TICKS", 1)
    gang = gang_leaders(env)[0]
    held_port, filler, sender = ports[0], ports[-1], ports[1]
    outputs = [gang, held_port]
    await set_timeout(env, ticks)
    env.log.info("timeout: HOL_TIMEOUT %d ticks, %s, outputs %s held", ticks, describe(env),
                 outputs)

    # Hold both outputs and fill their egress FIFOs from one port
    held = [lane for out in outputs for lane in set_columns_of(env, out)]
    for lane in held:
        env.sinks[lane].pause = True
    fill = [env.new_packet(filler, 1 << gang, 0, MAX_BYTES) for _ in range(8)]
    fill += [env.new_packet(filler, 1 << held_port, 0, MAX_BYTES) for _ in range(3)]
    for packet in fill:
        packet.discard[packet.outputs(env.num_ports)[0]] = (TIMEOUT, False)
        env.offer(packet)
    await wait_accepted(env, fill, limit=1000)
    await env.cycles(200)

    # Queue one head in every other crosspoint set to the held outputs
    heads = []
    for src in (gang, sender):
        for out in outputs:
            packet = env.new_packet(src, 1 << out, 0, MAX_BYTES)
            packet.discard[out] = (TIMEOUT, False)
            env.offer(packet)
            heads.append(packet)
    await wait_accepted(env, heads, limit=1000)
    env.log.info("timeout: heads %s queued behind full egress FIFOs",
                 [packet.ident for packet in heads])

    # Expect every head set discarded, all four lanes of it, while the outputs stay held
    bound = link_cycles(ticks * TICK + TICK // 4) + 200
    home = {}

    def watch():
        for packet in heads:
            out = packet.outputs(env.num_ports)[0]
            rows = set_columns_of(env, packet.src)
            if packet.ident not in home and charges_home(env, rows, set_columns_of(env, out)):
                home[packet.ident] = env.cycle
        return len(home) == len(heads)
    await wait_for(env, watch, bound, "timeout discards of every head set")
    last_in = max(packet.in_cycle for packet in heads)
    for packet in heads:
        out = packet.outputs(env.num_ports)[0]
        if packet.ident in home:
            packet.discard[out] = (TIMEOUT, True)
            age = (home[packet.ident] - packet.in_cycle) * CORE_PER_LINK
            if age < (ticks - 1) * TICK:
                env.error(f"head {packet.ident} freed {age:.0f} core cycles after it arrived, "
                          f"below the floor of {(ticks - 1) * TICK}")
    env.log.info("timeout: %d of %d head sets freed with the outputs held, last %d link cycles "
                 "after the last head arrived", len(home), len(heads),
                 max(home.values(), default=last_in) - last_in)

    # Release the outputs and let the fill packets in the FIFOs leave
    for lane in held:
        env.sinks[lane].pause = False
    await env.drain(limit=8000)
    sent = sum(1 for packet in fill if packet.delivered)
    env.log.info("timeout: %d of %d fill packets sent, the rest discarded", sent, len(fill))
    await set_timeout(env, 0)

    # Send through the outputs again
    for src in endpoints(env):
        for out in outputs:
            env.offer(env.new_packet(src, 1 << out, 0, random_length(env)))
    await env.drain(limit=8000)
    env.finish()


# Row drain of an input gang

@cocotb.test()
async def test_gang_drain(dut):
    env = await ganged_env(dut, 3603, ONE_GANG, credit_delay=8, cycle_limit=80000)
    gang = gang_leaders(env)[0]
    rows = set_columns_of(env, gang)
    others = [src for src in endpoints(env) if src != gang]
    length = knob("MCQ_CONTAIN_CYCLES", 1000)
    start_load(env, 0.8, length, sources=others)
    start_load(env, 0.8, length // 2, sources=[gang])
    await env.cycles(length // 4)

    # Repartition the gang's rows to two classes under load
    drain = RowDrain(env, gang, mode=MODE_TWO, regions=[64, 64])
    await drain.check_epoch()
    await drain.stop()
    await drain.write_commit()
    pending = await env.read_reg(regs.REG_ROW_PENDING)
    env.log.info("drain: gang %d committed to two classes, ROW_PENDING %#x", gang, pending)
    if [(pending >> row) & 1 for row in rows] != [1] * LANES:
        env.error(f"ROW_PENDING reads {pending:#x}, expected the leader's bit on rows {rows}")
    await drain.start()
    await drain.wait()
    status = await env.read_reg(regs.REG_DRAIN_STATUS)
    epochs = await env.read_reg(regs.REG_ROW_EPOCH)
    pending = await env.read_reg(regs.REG_ROW_PENDING)
    env.log.info("drain: DRAIN_STATUS %#x, ROW_EPOCH %#x, ROW_PENDING %#x", status, epochs,
                 pending)
    if [(status >> row) & 1 for row in rows] != [1] * LANES:
        env.error(f"DRAIN_STATUS reads {status:#x}, expected every row of gang {gang} set")
    if len({(epochs >> row) & 1 for row in rows}) != 1:
        env.error(f"ROW_EPOCH reads {epochs:#x}, rows {rows} differ")
    if pending & sum(1 << row for row in rows):
        env.error(f"ROW_PENDING reads {pending:#x} with the gang drained")
    drain.reset_adapter()
    await drain.wait_base()
    drain.check_counts()
    await drain.resume()

    # Send in both classes from the gang while the others run
    start_load(env, 0.8, length // 2, sources=[gang], classes=2)
    await env.cycles(length // 4)

    # Drain the gang with discard, keeping its mode
    await drain_row(env, gang, discard=True, commit=False)
    env.log.info("drain: gang %d drained with discard under load", gang)
    start_load(env, 0.8, length // 4, sources=[gang], classes=2)
    await env.drain(limit=20000)
    env.finish()


# Output and input disable of a gang

@cocotb.test()
async def test_gang_output_disable(dut):
    env = await ganged_env(dut, 3604, ONE_GANG, credit_delay=8, cycle_limit=60000)
    gang = gang_leaders(env)[0]
    lanes = set_columns_of(env, gang)
    length = knob("MCQ_CONTAIN_CYCLES", 1000)

    # Clear the members' own enables, which the gang ignores
    members = sum(1 << lane for lane in lanes[1:])
    await env.write_enables(everyone(env) & ~members, everyone(env) & ~members)
    env.log.info("output disable: members %s of gang %d disabled in both enables, %s", lanes[1:],
                 gang, describe(env))
    for src in endpoints(env):
        env.offer(env.new_packet(src, 1 << gang, 0, random_length(env)))
        env.offer(env.new_packet(gang, 1 << src, 0, random_length(env)))
    await env.drain(limit=8000)

    # Disable the output gang under load
    start_load(env, 0.9, length)
    await env.cycles(length // 3)
    for lane in lanes:
        env.trace_egress.add(lane)
    enables = everyone(env) & ~members & ~(1 << gang)
    before, after = await write_enable(env, regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    await env.cycles(ENABLE_RACE + 16)
    kept, raced = classify_disable(env, gang, before, after)
    env.log.info("output disable: gang %d disabled at link cycles %d to %d, %d packets written "
                 "before, %d raced", gang, before, after, kept, raced)

    # Expect no lane to start anything new, and every set of its columns freed
    await env.cycles(length)
    for lane in lanes:
        late = [cycle for cycle in env.egress_cycles.get(lane, [])
                if cycle > after + DISABLE_SETTLE]
        if late:
            env.error(f"lane {lane} of disabled gang {gang} moved {len(late)} words after the "
                      f"disable, first at link cycle {late[0]}")
    left = {lane: column_outstanding(env, lane) for lane in lanes}
    env.log.info("output disable: charges left in the gang's columns %s", left)
    await env.drain(limit=8000)

    # Enable the gang again and send to it
    await env.write_reg(regs.REG_OUT_ENABLE, everyone(env) & ~members)
    env.model.out_enable = everyone(env) & ~members
    await env.cycles(ENABLE_RACE + 16)
    for src in endpoints(env):
        env.offer(env.new_packet(src, 1 << gang, 0, random_length(env)))
    await env.drain(limit=8000)
    env.finish()


def frame_of(sink):
    frame = sink.recv_nowait(compact=False)
    words = list(frame.tdata)
    tuser = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(words)
    return words, list(tuser)


def ended_by_filler(words, tuser):
    return bool(tuser) and tuser[-1] and words[-1] == 0 and not any(tuser[:-1])


@cocotb.test()
async def test_gang_stuck_egress(dut):
    env = await ganged_env(dut, 3610, ONE_GANG, credit_delay=8, cycle_limit=60000)
    gang = gang_leaders(env)[0]
    lanes = set_columns_of(env, gang)
    src = (plain_ports(env) or [gang])[0]

    # Fill the gang's egress FIFOs past their depth, let each lane move a word, then hold
    sinks = {lane: env.sinks[lane] for lane in lanes}
    for sink in sinks.values():
        sink.pause = True
    stuck = [env.new_packet(src, 1 << gang, 0, MAX_BYTES) for _ in range(10)]
    for packet in stuck:
        env.offer(packet)
    await wait_accepted(env, stuck, limit=1000)
    await wait_for(env, lambda: all((int(dut.m_axis_tvalid.value) >> lane) & 1 for lane in lanes),
                   200, f"egress tvalid on every lane of gang {gang}")
    for lane in lanes:
        env.sinks[lane] = HeldSink()
    moved = list(env.eg_words)
    for sink in sinks.values():
        sink.pause = False
    await wait_for(env, lambda: all(env.eg_words[lane] > moved[lane] for lane in lanes), 20,
                   f"a word on every lane of gang {gang}")
    for sink in sinks.values():
        sink.pause = True
    await env.cycles(100)
    env.log.info("stuck egress: gang %d held after %s words on its lanes", gang,
                 [env.eg_words[lane] - moved[lane] for lane in lanes])

    # Disable the output gang and expect every count of its columns back while held
    enables = everyone(env) & ~(1 << gang)
    before, after = await write_enable(env, regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    classify_disable(env, gang, before, after)
    freed = await wait_for(env, lambda: all(column_outstanding(env, lane) == 0 for lane in lanes),
                           2000, f"counts of the columns of gang {gang} with its egress stuck")
    env.log.info("stuck egress: counts of columns %s home %s by link cycle %d", lanes,
                 "" if freed else "not", env.cycle)

    # Release the lanes and expect whole packets only, the open one included
    for sink in sinks.values():
        sink.pause = False
    await env.cycles(200)
    frames = {lane: [] for lane in lanes}
    for lane, sink in sinks.items():
        while not sink.empty():
            frames[lane].append(frame_of(sink))
        env.sinks[lane] = sink
    counts = [len(frames[lane]) for lane in lanes]
    if len(set(counts)) != 1:
        env.error(f"lanes of gang {gang} sent {counts} frames after the release")
    whole = 0
    for index in range(min(counts)):
        entries = [frames[lane][index] for lane in lanes]
        packet = env.scoreboard.packets.get(ident_of(entries[0][0][0]))
        if packet is None:
            env.error(f"frame {index} of lane 0 after the release names no known packet")
            continue
        shares = split(packet.words[:packet.declared_words])
        cut = False
        for lane, ((words, tuser), (share, _)) in enumerate(zip(entries, shares)):
            if words != share or any(tuser):
                ending = "a filler word" if ended_by_filler(words, tuser) else "a wrong frame"
                env.error(f"lane {lane}: packet {packet.ident} after the release ends in "
                          f"{ending}, expected its whole share")
                cut = True
        if cut:
            continue
        for lane, (words, tuser) in zip(range(LANES), entries):
            env.gang_egress[gang // LANES].receive(lane, Frame(words, tuser), env.cycle)
        whole += 1
    env.log.info("stuck egress: %d whole packets on every lane after the release", whole)
    if not whole:
        env.error(f"gang {gang} sent nothing after the release, expected the open packet whole")

    # Enable the gang again and send through it
    await env.write_reg(regs.REG_OUT_ENABLE, everyone(env))
    env.model.out_enable = everyone(env)
    await env.cycles(ENABLE_RACE + 16)
    for sender in endpoints(env):
        env.offer(env.new_packet(sender, 1 << gang, 0, random_length(env)))
    await env.drain(limit=8000)
    env.finish()


@cocotb.test()
async def test_gang_input_disable(dut):
    env = await ganged_env(dut, 3605, ONE_GANG, credit_delay=8, cycle_limit=60000)
    gang = gang_leaders(env)[0]
    rows = set_columns_of(env, gang)
    others = [src for src in endpoints(env) if src != gang]
    length = knob("MCQ_CONTAIN_CYCLES", 1000)
    start_load(env, 0.8, length, sources=others)

    # Open a gang packet whose last lane comes long after the others
    # Lane 3 is held back well past the skew limit by moving its frame later on the link,
    # so that the disable meets the packet open whatever the register timing.
    env.set_lane_skew(gang // LANES, [0, 0, 0, 4])
    open_packet = env.new_packet(gang, 1 << others[0], 0, MAX_BYTES)
    env.offer(open_packet)
    await wait_for(env, lambda: any(row == rows[-1] for _, row, _ in env.delayed), 200,
                   "lane 3 frame of the open packet")
    env.delayed = type(env.delayed)((due + 80 if row == rows[-1] else due, row, frame)
                                    for due, row, frame in env.delayed)
    await wait_for(env, lambda: (env.in_words[rows[0]] >= 2
                                 or open_packet not in env.inflight[rows[0]]), 100,
                   "two words on lane 0")

    # Disable past the enable race, so the header must see the old enable
    await env.cycles(ENABLE_RACE)
    enables = everyone(env) & ~(1 << gang)
    before, after = await write_enable(env, regs.REG_IN_ENABLE, enables)
    env.model.in_enable = enables
    env.set_lane_skew(gang // LANES, [0, 0, 0, 0])
    env.log.info("input disable: gang %d disabled at link cycles %d to %d with packet %d open",
                 gang, before, after, open_packet.ident)

    # Send more packets on the disabled gang, which are dropped unwritten on every lane
    dropped = [env.new_packet(gang, 1 << out, 0, random_length(env)) for out in endpoints(env)]
    for packet in dropped:
        env.offer(packet)
    await wait_accepted(env, [open_packet] + dropped, limit=1000)
    await env.cycles(ENABLE_RACE + 200)
    if open_packet.in_cycle < before:
        env.error(f"packet {open_packet.ident} finished before the disable, the case is lost")
    elif open_packet.delivered:
        env.error(f"packet {open_packet.ident} open at the input disable was delivered")
    open_packet.outcome = DROP_ERROR
    open_packet.link_lost = True
    for packet in dropped:
        if packet.outcome != DROP_DISABLED:
            env.error(f"packet {packet.ident} sent after the disable predicted {packet.outcome}")

    # Recover the gang by a drain, an adapter reset and the enable
    drain = await drain_row(env, gang, commit=True, resume=False, in_step=False)
    await env.write_reg(regs.REG_IN_ENABLE, everyone(env))
    env.model.in_enable = everyone(env)
    await drain.resume()
    for out in endpoints(env):
        env.offer(env.new_packet(gang, 1 << out, 0, random_length(env)))
    await env.drain(limit=8000)
    for out in endpoints(env):
        if not any(packet.src == gang and out in packet.delivered and packet.sent_cycle > after
                   for packet in env.scoreboard.packets.values()):
            env.error(f"gang {gang} sent nothing to output {out} after it was enabled again")
    env.finish()


# ECC injection into the member crosspoints of a set

def report(env, packet, column, kind):
    out = packet.outputs(env.num_ports)[0]
    late = packet.delivered.get(out, env.cycle) + 64
    env.stats.ecc_event(column, kind, packet.sent_cycle, late)


async def send_one(env, src, out):
    packet = env.new_packet(src, 1 << out, 0, MAX_BYTES)
    env.offer(packet)
    await wait_for(env, lambda: out in packet.delivered, 2000,
                   f"packet {packet.ident} at output {out}")
    return packet


def flipped(packet, word, lane):
    words = list(packet.words[:packet.declared_words])
    words[word] ^= 3 << (LANE_W * lane)
    return words


@cocotb.test()
async def test_gang_member_ecc(dut):
    env = await ganged_env(dut, 3606, ONE_GANG, credit_delay=8, cycle_limit=60000)
    gang = gang_leaders(env)[0]
    ports = plain_ports(env)
    data, side, desc = (regs.INJECT_TARGET_DATA, regs.INJECT_TARGET_SIDE,
                        regs.INJECT_TARGET_DESC)
    await env.write_reg(regs.REG_INT_STATUS, regs.INT_MASK)

    # Cases: name, source, output, member row, member column, the word that lands there
    cases = [("gang to gang", gang, gang, gang + 1, gang + 1, 1),
             ("gang to gang", gang, gang, gang + 2, gang + 2, 2),
             ("gang to gang", gang, gang, gang + 3, gang + 3, 3)]
    if ports:
        cases += [("gang to port", gang, ports[0], gang + 3, ports[0], 3),
                  ("port to gang", ports[1 % len(ports)], gang, ports[1 % len(ports)], gang + 2, 2)]

    for name, src, out, row, column, word in cases:
        # Correct a single data error
        lane = word % 4
        await arm(env, row, column, data, lane)
        packet = await send_one(env, src, out)
        report(env, packet, column, "data_corr")
        await expect_disarmed(env, f"{name}, single error in ({row}, {column})")
        await expect_cause(env, regs.INT_CORRECTED, "CORRECTED")
        env.log.info("ECC: %s, single error in lane %d of member (%d, %d) corrected", name, lane,
                     row, column)

        # Mark the packet on every lane for a double data error and a side parity error
        for target, what in ((data, "double data error"), (side, "side parity error")):
            await arm(env, row, column, target, (lane + 1) % 4, double=target == data)
            packet = env.new_packet(src, 1 << out, 0, MAX_BYTES)
            stored = (flipped(packet, word, (lane + 1) % 4) if target == data
                      else list(packet.words[:packet.declared_words]))
            packet.altered[out] = (stored, True)
            env.offer(packet)
            await wait_for(env, lambda: out in packet.delivered, 2000,
                           f"packet {packet.ident} at output {out}")
            report(env, packet, column, "data_uncorr")
            await expect_disarmed(env, f"{name}, {what} in ({row}, {column})")
            await expect_cause(env, regs.INT_DATA_UNCORR, "DATA_UNCORR")
            env.log.info("ECC: %s, %s in member (%d, %d) marks the packet", name, what, row,
                         column)

        # Store a descriptor error in the member, which no one reads
        for double in (False, True):
            await arm(env, row, column, desc, double=double)
            packets = [await send_one(env, src, out) for _ in range(3)]
            await expect_disarmed(env, f"{name}, descriptor error in ({row}, {column})")
            status = await env.read_reg(regs.REG_INT_STATUS)
            quiet = regs.INT_CORRECTED | regs.INT_DESC_UNCORR
            if status & quiet:
                env.error(f"{name}: INT_STATUS {status:#04x} after a descriptor error in member "
                          f"({row}, {column}), which is never read")
            env.log.info("ECC: %s, %s descriptor error in member (%d, %d) stored, packets %s "
                         "sent", name, "double" if double else "single", row, column,
                         [packet.ident for packet in packets])

    # Correct a descriptor error in the leader of a set, as for a port
    await arm(env, gang, gang, desc)
    packet = await send_one(env, gang, gang)
    report(env, packet, gang, "desc_corr")
    await expect_disarmed(env, "leader descriptor")
    await expect_cause(env, regs.INT_CORRECTED, "CORRECTED")
    await env.drain(limit=4000)
    env.finish()


# Sideband loss on one lane

class LaneLoss:
    """Drops or corrupts every n-th sideband word of one credit port and times the healing."""

    def __init__(self, env, port, every):
        self.env = env
        self.port = port
        self.every = every
        self.words = 0
        self.lost = {}
        self.losses = 0
        self.healed = 0
        self.worst = 0

    def __call__(self, port, word, cycle):
        if port != self.port:
            return word
        self.words += 1
        fields = decode_credit(word)
        key = fields["group"]
        if self.words % self.every == 0:
            self.losses += 1
            self.lost.setdefault(key, cycle)
            if self.losses % 2:
                return None
            return word ^ (1 << self.env.rng.randrange(64))
        since = self.lost.pop(key, None)
        if since is not None and self.env.adapters[port].accepts(fields):
            self.healed += 1
            self.worst = max(self.worst, cycle - since)
        return word


@cocotb.test()
async def test_gang_lane_credit_loss(dut):
    env = await ganged_env(dut, 3607, ONE_GANG, credit_delay=8, cycle_limit=60000)
    gang = gang_leaders(env)[0]
    port = gang + 2
    every = knob("MCQ_GANG_LOSS_EVERY", 20)
    heal_limit = 64
    tap = LaneLoss(env, port, every)
    env.credit_tap = tap
    env.tracker.limit = 4 * heal_limit
    length = knob("MCQ_LOSS_CYCLES", 3000)
    start_load(env, 0.9, length)
    env.log.info("credit loss: one word in %d dropped or corrupted on credit port %d, lane 2 "
                 "of gang %d, %s", every, port, gang, describe(env))
    await env.cycles(length)
    await env.drain(limit=20000)
    env.log.info("credit loss: %d words on port %d, %d lost, %d healed, worst %d link cycles",
                 tap.words, port, tap.losses, tap.healed, tap.worst)
    if not tap.losses:
        env.error("credit loss: no sideband word was lost, the run is too short")
    if tap.worst > heal_limit:
        env.error(f"credit loss: a lost count took {tap.worst} link cycles to arrive, limit "
                  f"{heal_limit}")
    env.finish()


# Core reset with gangs active

def lane_frame_fits(words, tuser, shares):
    """A lane frame is one of the shares whole, or a start of one ended by a filler word."""
    if not any(tuser):
        return words in shares
    if any(tuser[:-1]) or words[-1] != 0:
        return False
    return any(share[:len(words) - 1] == words[:-1] for share in shares
               if len(words) <= len(share))


@cocotb.test()
async def test_gang_core_reset(dut):
    env = await ganged_env(dut, 3608, ONE_GANG, credit_delay=8, egress_ready=0.9,
                           cycle_limit=60000)
    gang = gang_leaders(env)[0]
    lanes = set_columns_of(env, gang)
    length = knob("MCQ_CONTAIN_CYCLES", 1000)
    start_load(env, 0.9, length)
    await env.cycles(length // 3)

    # Take the output gang's lanes off the monitor, which cannot pair frames cut apart
    candidates = [packet for packet in env.scoreboard.packets.values()
                  if (packet.mask >> gang) & 1 and gang not in packet.delivered]
    sinks = {lane: env.sinks[lane] for lane in lanes}
    for lane in lanes:
        env.sinks[lane] = HeldSink()
        sinks[lane].pause = False
    await Timer(env.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
    env.log.info("core reset: asserted at link cycle %d with gang %d active", env.cycle, gang)
    await env.assert_resets(dut.core_rst_n)
    env.feeding = False
    for _ in range(32):
        await RisingEdge(dut.link_clk)
        if not int(dut.s_axis_tready.value):
            break
    flush_links(env)
    env.gang_core_reset()
    flush_queues(env, range(env.num_ports))
    for adapter in env.adapters:
        adapter.core_reset(MODE_ONE, [XP_DEPTH])
    await env.cycles(env.rng.randrange(8, 40))
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()
    env.credit_open = True
    env.feeding = True
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False

    # Release on a core edge with a read of GANG_STATUS set up in that cycle
    first = cocotb.start_soon(env.read_reg(REG_GANG_STATUS))
    await RisingEdge(dut.core_clk)
    dut.core_rst_n.value = 1
    status = await first
    shadow = await env.read_reg(REG_GANG)
    env.log.info("core reset: GANG_STATUS %#x in the first access, GANG %#x", status, shadow)
    if status or shadow:
        env.error(f"GANG_STATUS {status:#x} and GANG {shadow:#x} after a core reset, expected 0")
    await env.wait_ready()

    # Read what the lanes ended with, every frame whole or ended by a filler word
    await env.cycles(200)
    shares = {}
    for packet in candidates:
        for lane, (words, _) in enumerate(split(packet.words[:packet.declared_words])):
            shares.setdefault(lane, []).append(words)
    frames = 0
    for lane, sink in sinks.items():
        while not sink.empty():
            frame = sink.recv_nowait(compact=False)
            words = list(frame.tdata)
            tuser = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(words)
            frames += 1
            if not lane_frame_fits(words, tuser, shares.get(lane - gang, [])):
                env.error(f"lane {lane}: frame of {len(words)} words around the core reset is "
                          f"neither a lane share nor a start of one ended by a filler word")
        env.sinks[lane] = sink
    env.log.info("core reset: %d lane frames read around the reset", frames)

    # Run the group as ports, then gang it again
    for src in range(env.num_ports):
        env.offer(env.new_packet(src, 1 << ((src + 1) % env.num_ports), 0, random_length(env)))
    await env.drain(limit=8000)
    await env.set_gangs(ONE_GANG)
    start_load(env, 0.9, length // 2)
    await env.drain(limit=20000)
    env.log.info("core reset: %d packets lost, %d cut by a filler word, %d delivered late",
                 env.scoreboard.lost_to_reset, env.scoreboard.cut_by_reset, env.scoreboard.late)
    env.finish()


# Link reset with gangs active

class CutLanes:
    """Stands in for an output gang's monitor across a link reset.

    A link reset cuts each lane on its own. A lane inside a packet loses the rest of
    its share, and a lane that had not begun its share sends it whole later. The
    frames of a cut packet on the other lanes are dropped here, so that later
    packets pair up again.
    """

    def __init__(self, env, group):
        self.env = env
        self.leader = LANES * group
        self.inner = env.gang_egress[group]
        self.arrived = [0] * LANES
        self.skip = [set() for _ in range(LANES)]
        self.cuts = 0
        env.gang_egress[group] = self

    def pending(self):
        return self.inner.pending()

    def core_reset(self):
        return self.inner.core_reset()

    def receive(self, lane, frame, cycle):
        index = self.arrived[lane]
        self.arrived[lane] += 1
        if index not in self.skip[lane]:
            self.inner.receive(lane, frame, cycle)
            return
        self.skip[lane].discard(index)
        if lane == 0:
            self._cut(ident_of(list(frame.tdata)[0]))

    def _cut(self, ident):
        self.cuts += 1
        self.env.scoreboard.link_reset({self.leader: ident})

    # Drop the lanes' frames of every packet a lane was inside, with the ports quiet
    def reset(self):
        env = self.env
        queues = self.inner.lanes
        queued = [len(queue) for queue in queues]
        inside = {lane: queued[lane] for lane in range(LANES)
                  if env.eg_in_packet[self.leader + lane]}
        if not inside:
            return
        self.inner.start_limit = None
        for index in sorted(set(inside.values()), reverse=True):
            ident = None
            for lane in range(LANES):
                if inside.get(lane) == index:
                    if lane == 0:
                        ident = env.eg_ident[self.leader]
                elif queued[lane] > index:
                    if lane == 0:
                        ident = ident_of(queues[lane][index][0][0])
                    del queues[lane][index]
                else:
                    self.skip[lane].add(self.arrived[lane] + index - queued[lane])
            if ident is not None:
                self._cut(ident)
        for lane in inside:
            env.sinks[self.leader + lane].assert_reset(True)
            env.sinks[self.leader + lane].assert_reset(False)
        env.log.info("link reset: output gang %d lanes %s inside packets %s", self.leader,
                     sorted(inside), sorted(set(inside.values())))


@cocotb.test()
async def test_gang_link_reset(dut):
    env = await ganged_env(dut, 3609, ONE_GANG, credit_delay=8, cycle_limit=100000)
    monitors = [CutLanes(env, leader // LANES) for leader in gang_leaders(env)]
    length = knob("MCQ_RESET_CYCLES", 600)
    resets = knob("MCQ_GANG_RESETS", 3)
    for leader in gang_leaders(env):
        env.set_lane_skew(leader // LANES, "random")
    env.log.info("link reset: %s, lanes skewed at random", describe(env))

    # Reset the links several times under load into gangs and ports
    for index in range(resets):
        start_load(env, 0.9, length)
        await env.cycles(env.rng.randrange(length // 4, 3 * length // 4))

        def cut_gang_outputs():
            for monitor in monitors:
                monitor.reset()
        cut = await link_reset(env, cut_gang_outputs)
        env.log.info("link reset %d: %d packets closed at the inputs, %d gang packets cut at "
                     "the outputs so far", index, len(cut), sum(m.cuts for m in monitors))
        await env.drain(limit=20000)

    # Check clean packets on every pair
    for src in endpoints(env):
        for out in endpoints(env):
            env.offer(env.new_packet(src, 1 << out, 0, random_length(env)))
    await env.drain(limit=8000)
    env.finish()




# Drain commands at the edge of a gang switch

EDGE_GROUP = 1
EDGE_KINDS = ("go", "discard", "resume")
NEAR_COMMIT = (-4, -3, -2, 2, 3, 4)

# Lane of the named row and the command of each change near the commit, a gang and a
# split in turn
NEAR_CASES = ((0, "go"), (0, "discard"), (1, "resume"), (0, "resume"), (2, "discard"),
              (1, "go"), (0, "resume"), (2, "resume"), (3, "go"), (0, "go"), (1, "discard"),
              (3, "discard"))
EDGE_TRAFFIC = 300
EDGE_HOLD = 40
EDGE_DRAIN_LIMIT = 6000
EDGE_IDLE_LIMIT = 100
EDGE_DENSE = (3, 2)
EDGE_SIDES = {None: "either way", True: "ganged", False: "as ports"}


def edge_rows():
    return list(range(LANES * EDGE_GROUP, LANES * EDGE_GROUP + LANES))


def edge_bits():
    return 0xF << (LANES * EDGE_GROUP)


def edge_command(row, kind):
    if kind == "resume":
        return command(row, regs.DRAIN_RESUME)
    if kind == "discard":
        return command(row, regs.DRAIN_DISCARD)
    return command(row)


def edge_effect(row, kind, ganged):
    """Refusal and drained rows of a command that meets the group ganged or not."""
    leader = LANES * EDGE_GROUP
    if ganged and row != leader:
        return True, []
    if kind == "resume":
        return False, []
    return False, edge_rows() if ganged else [row]


class TimedBus:
    """APB transfers on counted core edges, back to back unless a gap is asked for."""

    def __init__(self, env):
        self.env = env
        self.bus = env.apb.bus
        self.edge = 0

    async def idle(self, edges):
        for _ in range(edges):
            await RisingEdge(self.env.dut.core_clk)
            self.edge += 1

    # Drive one transfer from the next edge
    async def transfer(self, address, value=None):
        env = self.env
        bus = self.bus
        write = value is not None
        bus.paddr.value = address
        bus.pwrite.value = int(write)
        bus.pwdata.value = value if write else 0
        bus.pstrb.value = 0xF if write else 0
        bus.pprot.value = 0
        bus.penable.value = 0
        bus.psel.value = 1
        await self.idle(1)
        bus.penable.value = 1
        waits = 0
        while True:
            await FallingEdge(env.dut.core_clk)
            if int(bus.pready.value) or waits > APB_LIMIT:
                break
            waits += 1
            await self.idle(1)
        data = int(bus.prdata.value)
        error = int(bus.pslverr.value)
        await self.idle(1)
        bus.psel.value = 0
        bus.penable.value = 0
        bus.pwrite.value = 0
        bus.pstrb.value = 0
        if waits > APB_LIMIT:
            env.error(f"access to {address:#06x} not ready within {APB_LIMIT} core cycles")
        if write and not error:
            env.stats.register_write(address, value, env.cycle)
        return data, error, self.edge


async def timed_sequence(env, steps):
    """Run `steps(bus)` with the APB port to itself, from the edge after it is free."""
    async with env.apb_lock:
        while not env.apb.idle:
            await RisingEdge(env.dut.core_clk)
        bus = TimedBus(env)
        await bus.idle(1)
        return await steps(bus)


def follow_commit(env, target):
    env.gang_target = target << EDGE_GROUP
    env.model.pending = {EDGE_GROUP}


async def commit_with_command(env, target, value, offset):
    """Commit the group's change and write DRAIN_CTRL `offset` core cycles from the commit."""
    if abs(offset) < 2:
        raise ValueError(f"offset {offset}: two APB writes are at least two core cycles apart")

    async def steps(bus):
        await bus.transfer(REG_GANG, target << EDGE_GROUP)
        if offset < 0:
            _, error, written = await bus.transfer(regs.REG_DRAIN_CTRL, value)
            await bus.idle(-offset - 2)
            _, _, committed = await bus.transfer(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        else:
            _, _, committed = await bus.transfer(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
            await bus.idle(offset - 2)
            _, error, written = await bus.transfer(regs.REG_DRAIN_CTRL, value)
        return error, written - committed

    error, seen = await timed_sequence(env, steps)
    follow_commit(env, target)
    if seen != offset:
        env.error(f"DRAIN_CTRL written {seen} core cycles from the commit, asked for {offset}")
    return error


async def commit_then_command(env, target, value, limit=400):
    """Commit, read GANG_STATUS back to back, and write DRAIN_CTRL in the transfer after
    the first read that shows the switch.

    Returns PSLVERR and the core cycles from the commit to that read and to the write.
    """

    async def steps(bus):
        await bus.transfer(REG_GANG, target << EDGE_GROUP)
        _, _, committed = await bus.transfer(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        while bus.edge - committed < limit:
            status, _, read = await bus.transfer(REG_GANG_STATUS)
            active = (status >> EDGE_GROUP) & 1
            pending = (status >> (STATUS_PENDING_SHIFT + EDGE_GROUP)) & 1
            if active == target and not pending:
                _, error, written = await bus.transfer(regs.REG_DRAIN_CTRL, value)
                return error, read - committed, written - committed
        return None, None, None

    result = await timed_sequence(env, steps)
    follow_commit(env, target)
    if result[0] is None:
        env.error(f"group {EDGE_GROUP} not switched within {limit} core cycles of the commit")
    return result


async def group_status(env):
    status = await env.read_reg(REG_GANG_STATUS)
    active = (status >> EDGE_GROUP) & 1
    pending = (status >> (STATUS_PENDING_SHIFT + EDGE_GROUP)) & 1
    return active, pending


def hold_group(env):
    """Keep the group's inputs from sending and every input from naming the group."""
    env.held_rows = set(edge_rows())
    env.model.held_mask = edge_bits()


def release_group(env):
    env.held_rows = set()
    env.model.held_mask = 0
    for adapter in env.adapters + list(env.gang_adapters.values()):
        adapter.blocked = False


async def wait_links_idle(env, limit=2000):
    start = env.cycle
    while env.delayed or any(env.inflight):
        if env.cycle - start > limit:
            env.error(f"links not idle within {limit} link cycles")
            return
        await RisingEdge(env.dut.link_clk)


def group_queued(env):
    """Packets still queued in an adapter that come from the group or name it."""
    rows = edge_rows()
    for adapter in env.adapters + list(env.gang_adapters.values()):
        for queue in adapter.voqs.values():
            if any(packet.src in rows or packet.mask & edge_bits() for packet in queue):
                return True
    return False


async def wait_group_quiet(env, limit=8000):
    """Wait until the group's packets are out and every count of its rows and columns is home."""
    start = env.cycle
    while group_queued(env) or not env._rows_quiet(set(edge_rows())):
        if env.cycle - start > limit:
            env.error(f"group {EDGE_GROUP} not quiet within {limit} link cycles")
            return
        await RisingEdge(env.dut.link_clk)


async def wait_epoch_words(env, limit=1000):
    """Keep the epoch rule: every row of the group has taken a word of its current epoch."""
    start = env.cycle
    while not all(env.adapters[row].words_accepted for row in edge_rows()):
        if env.cycle - start > limit:
            env.error(f"rows {edge_rows()} took no credit word of their epoch within {limit} "
                      f"link cycles")
            return
        await RisingEdge(env.dut.link_clk)


async def wait_drained(env, row, limit=EDGE_DRAIN_LIMIT):
    start = env.cycle
    while not (await env.read_reg(regs.REG_DRAIN_STATUS) >> row) & 1:
        if env.cycle - start > limit:
            return False
        await env.cycles(4)
    return True


def mark_discards(env, source):
    for (src, _, _), flow in env.scoreboard.flows.items():
        if src == source:
            for packet in flow:
                if packet.outcome == DELIVER:
                    packet.outcome = DRAIN_DISCARD


async def rebase_rows(env, rows):
    """Reset the lane adapters of drained rows with the epochs they show, and wait for bases."""
    epochs = await env.read_reg(regs.REG_ROW_EPOCH)
    for row in rows:
        lane = env.adapters[row]
        lane.reconfigure(lane.mode, lane.region_sizes, (epochs >> row) & 1)
    start = env.cycle
    while not all(env.adapters[row].based() for row in rows):
        if env.cycle - start > 1000:
            env.error(f"rows {rows} took no base in the epochs {epochs:#x} within 1000 link "
                      f"cycles")
            return
        await RisingEdge(env.dut.link_clk)


class EdgeCases:
    """Gang changes of one group, each met by one drain command, checked step by step."""

    def __init__(self, env, drain_limit=EDGE_DRAIN_LIMIT):
        self.env = env
        self.drain_limit = drain_limit
        self.failed = []
        self.sides = {0: [], 1: []}

    def fail(self, case, text):
        self.env.error(f"{case}: {text}")
        if not self.failed or self.failed[-1] != case:
            self.failed.append(case)

    # Find the state the command met
    async def classify(self, case, row, kind, error, known):
        env = self.env
        leader = LANES * EDGE_GROUP
        if error:
            ganged = True
        elif kind == "resume":
            ganged = False if row != leader else None
        else:
            if not await wait_drained(env, row, self.drain_limit):
                active, pending = await group_status(env)
                causes = await env.read_reg(regs.REG_INT_STATUS)
                self.fail(case, f"PSLVERR 0, and DRAIN_STATUS bit {row} not set within "
                          f"{self.drain_limit} link cycles, GANG_STATUS shows active {active} "
                          f"pending {pending}, DRAIN_DONE "
                          f"{int(bool(causes & regs.INT_DRAIN_DONE))}")
                return None, []
            status = await env.read_reg(regs.REG_DRAIN_STATUS) & edge_bits()
            if status == edge_bits() and row == leader:
                ganged = True
            elif status == 1 << row:
                ganged = False
            else:
                self.fail(case, f"DRAIN_STATUS reads {status:#x} in the group after a drain of "
                          f"row {row}")
                return None, []
        if known is not None and ganged is not None and ganged != known:
            self.fail(case, f"the command met the group {EDGE_SIDES[ganged]}, expected "
                      f"{EDGE_SIDES[known]}")
        if ganged is None:
            return None, []
        want_error, drained = edge_effect(row, kind, ganged)
        if bool(error) != want_error:
            self.fail(case, f"PSLVERR {error}, expected {int(want_error)}")
        return ganged, drained

    # Check a held drain
    async def check_drain(self, case, target, ganged, drained, epochs):
        env = self.env
        leader = LANES * EDGE_GROUP
        before = ganged == (target == 0)
        want = (1 - target, 1) if before else (target, 0)
        active, pending = await group_status(env)
        if (active, pending) != want:
            self.fail(case, f"GANG_STATUS shows active {active} pending {pending} with the drain "
                      f"held, expected {want[0]} and {want[1]}")
        if before:
            await env.cycles(EDGE_HOLD)
            if await group_status(env) != want:
                self.fail(case, f"group switched with row {drained[0]} held in a drain")
        status = await env.read_reg(regs.REG_INT_STATUS)
        if not status & regs.INT_DRAIN_DONE:
            self.fail(case, f"INT_STATUS {status:#04x} without DRAIN_DONE after the drain")
        pending_rows = await env.read_reg(regs.REG_ROW_PENDING)
        if pending_rows & edge_bits():
            self.fail(case, f"ROW_PENDING reads {pending_rows:#x} with no row commit made")
        now = await env.read_reg(regs.REG_ROW_EPOCH)
        seen = [(now >> row) & 1 for row in drained]
        if len(set(seen)) != 1:
            self.fail(case, f"ROW_EPOCH bits {seen} of the drained rows {drained} differ")

        # Skip a split member, which returns to an epoch of its own
        if before or drained[0] == leader:
            want_epoch = ((epochs >> drained[0]) & 1) ^ 1
            if seen[0] != want_epoch:
                self.fail(case, f"ROW_EPOCH bit {drained[0]} is {seen[0]} after the drain, "
                          f"expected {want_epoch}")
        return before

    async def run(self, case, target, row, kind, send, known=None, offset=None, early=None):
        """One change of the group, with `send(value)` writing the commit and the command.

        `early` gives the rows of a drain started before the commit and the epochs before it.
        """
        env = self.env
        leader = LANES * EDGE_GROUP
        await wait_epoch_words(env)
        await env.write_reg(regs.REG_INT_STATUS, regs.INT_DRAIN_DONE)
        epochs = await env.read_reg(regs.REG_ROW_EPOCH)
        if kind == "discard" and not edge_effect(row, kind, env.is_ganged(row))[0]:
            mark_discards(env, leader if env.is_ganged(row) else row)
        error = await send(edge_command(row, kind))
        ganged, drained = await self.classify(case, row, kind, error, known)
        if ganged is not None and offset is not None:
            self.sides[target].append((offset, ganged))

        # Reset the adapters and release the drain
        # The adapters are reset without waiting for their counts, because the last counts
        # may come only in words of the new epoch.
        if drained:
            before = await self.check_drain(case, target, ganged, drained, epochs)
            if not before:
                await env.wait_gangs(limit=4000)
            await rebase_rows(env, drained)
            await env.write_reg(regs.REG_DRAIN_CTRL, command(drained[0], regs.DRAIN_RESUME))
            status = await env.read_reg(regs.REG_DRAIN_STATUS)
            if status & edge_bits():
                self.fail(case, f"DRAIN_STATUS reads {status:#x} after the resume")

        # Rebase after an early drain that ended
        if early and early[0]:
            now = await env.read_reg(regs.REG_ROW_EPOCH)
            ended = ((now ^ early[1]) >> early[0][0]) & 1
            env.log.info("edge: early drain of rows %s %s before the resume", early[0],
                         "ended" if ended else "was cancelled")
            if ended:
                await rebase_rows(env, early[0])
            elif await env.read_reg(regs.REG_INT_STATUS) & regs.INT_DRAIN_DONE:
                self.fail(case, "DRAIN_DONE raised by a drain that the resume cancelled")

        # Follow the switch
        await wait_group_quiet(env)
        await env.wait_gangs(limit=4000)
        status = await env.read_reg(regs.REG_DRAIN_STATUS)
        if status & edge_bits():
            self.fail(case, f"DRAIN_STATUS reads {status:#x} in the group after the switch")
        if target:
            epochs = await env.read_reg(regs.REG_ROW_EPOCH)
            if len({(epochs >> lane) & 1 for lane in edge_rows()}) != 1:
                self.fail(case, f"ROW_EPOCH reads {epochs:#x}, rows {edge_rows()} of the gang "
                          f"differ")
        release_group(env)
        env.log.info("edge: %s, PSLVERR %d, met the group %s, drained %s", case, error,
                     EDGE_SIDES[ganged], drained)

    def boundary(self, target):
        """Offsets of the last command that met the old state and the first that met the new."""
        old = target == 0
        sides = self.sides[target]
        last_old = max((offset for offset, ganged in sides if ganged == old), default=None)
        first_new = min((offset for offset, ganged in sides if ganged != old), default=None)
        return last_old, first_new

    def report(self, what):
        self.env.log.info("edge: %s, %d cases failed %s", what, len(self.failed), self.failed)


def send_through_edge(env, count=1, partners=None):
    """Packets each way between the group's inputs and outputs and the ports outside it.

    Each input or output of the group meets every port outside it, or `partners` of
    them drawn at random.
    """
    rows = edge_rows()
    inside = [port for port in endpoints(env) if port in rows]
    outside = [port for port in endpoints(env) if port not in rows]
    for port in inside:
        others = outside if partners is None else env.rng.sample(outside, partners)
        for other in others:
            for _ in range(count):
                env.offer(env.new_packet(port, 1 << other, 0, random_length(env)))
                env.offer(env.new_packet(other, 1 << port, 0, random_length(env)))


def case_name(target, row, kind, when):
    return f"{'gang' if target else 'split'}, {kind} to row {row} {when}"


@cocotb.test()
async def test_gang_drain_near_commit(dut):
    env = FabricEnv(dut, seed=3610, credit_delay=8, cycle_limit=150000)
    await env.start()
    cases = EdgeCases(env)
    rows = edge_rows()
    count = knob("MCQ_EDGE_NEAR_CASES", len(NEAR_CASES))
    env.log.info("edge: %d changes of group %d under load, each met by a drain command %s core "
                 "cycles from the commit", count, EDGE_GROUP, list(NEAR_COMMIT))

    for index in range(count):
        target = 0 if env.is_ganged(rows[0]) else 1
        lane, kind = NEAR_CASES[index % len(NEAR_CASES)]
        row = rows[lane]
        offset = NEAR_COMMIT[index % len(NEAR_COMMIT)]
        case = case_name(target, row, kind, f"{offset} core cycles from the commit")

        # Load every input, then stop it
        start = env.cycle
        for src in endpoints(env):
            outputs = [out for out in endpoints(env) if out != src]
            env.attach(src, stream(env, env.rng, src, outputs, "random", load=0.7, start=start,
                                   stop=start + EDGE_TRAFFIC))
        await env.cycles(EDGE_TRAFFIC // 2)
        flush_queues(env, range(env.num_ports))
        for gang in env.gang_adapters.values():
            gang.voqs.clear()
            gang.order.clear()
        hold_group(env)
        await wait_links_idle(env)
        await env.cycles(CHECK_SETTLE)
        queued = sum(1 for packet in env.scoreboard.packets.values()
                     if packet.src in rows and packet.outcome == DELIVER and not packet.delivered)
        env.log.info("edge: case %d, %s, %d packets of the group not yet out", index, case,
                     queued)

        # Start a drain to resume
        early = None
        if kind == "resume":
            await wait_epoch_words(env)
            epochs = await env.read_reg(regs.REG_ROW_EPOCH)
            _, error = await transfer(env, regs.REG_DRAIN_CTRL, command(row))
            want, drained = edge_effect(row, "go", env.is_ganged(row))
            if bool(error) != want:
                cases.fail(case, f"drain ahead of the commit gives PSLVERR {error}, expected "
                           f"{int(want)}")
            early = (drained, epochs)

        async def send(value):
            return await commit_with_command(env, target, value, offset)
        await cases.run(case, target, row, kind, send, known=target == 0, offset=offset,
                        early=early)

    # Compare everything
    send_through_edge(env, count=2)
    await env.drain(limit=20000)
    cases.report("drain commands near the commit")
    env.finish()


class SwitchEdge:
    """Changes of the group from an idle switch, with one-word load among the other ports."""

    def __init__(self, env):
        self.env = env
        self.cases = EdgeCases(env, drain_limit=EDGE_IDLE_LIMIT)
        self.rows = edge_rows()
        self.delays = {0: [], 1: []}
        self.outside = [port for port in range(env.num_ports) if port not in self.rows]

    # Load the other ports with one-word packets
    # One-word packets let every ingress take a gang change at once, so the switch
    # comes at the same cycle after each commit.
    def start_load(self):
        env = self.env
        for src in self.outside:
            outputs = [out for out in self.outside if out != src]
            env.attach(src, stream(env, env.rng, src, outputs, "min", load=0.5, start=env.cycle))
        env.log.info("edge: group %d changed with one-word load among ports %s", EDGE_GROUP,
                     self.outside)

    def target(self):
        return 0 if self.env.is_ganged(self.rows[0]) else 1

    async def change(self, row, kind, send, when, known=None, offset=None):
        env = self.env
        target = self.target()
        case = case_name(target, row, kind, when)

        # Send through the group, then hold it
        send_through_edge(env, partners=1)
        await wait_group_quiet(env)
        hold_group(env)
        await self.cases.run(case, target, row, kind, lambda value: send(target, value), known,
                             offset)

    async def at_offset(self, row, kind, offset):
        async def send(target, value):
            return await commit_with_command(self.env, target, value, offset)
        await self.change(row, kind, send, f"{offset} core cycles after the commit",
                          offset=offset)

    # Write the command after the status
    async def after_status(self, row, kind):
        seen = {}

        async def send(target, value):
            error, read, written = await commit_then_command(self.env, target, value)
            seen.update(target=target, read=read, written=written)
            return error
        await self.change(row, kind, send, "right after GANG_STATUS shows the switch",
                          known=self.target() == 1)
        if seen.get("read") is not None:
            self.delays[seen["target"]].append(seen["read"])
            self.env.log.info("edge: GANG_STATUS showed the switch %d core cycles after the "
                              "commit, command written at %d", seen["read"], seen["written"])

    def delay(self):
        """Core cycles from the commit to the first read that shows the switch, both ways."""
        for target in (1, 0):
            if not self.delays[target]:
                self.env.error(f"no switch time measured for target {target}")
                return None
        return min(min(self.delays[0]), min(self.delays[1]))

    async def finish(self, what):
        env = self.env
        for target in (1, 0):
            last_old, first_new = self.cases.boundary(target)
            env.log.info("edge: %s, switch read at %s core cycles after the commit, last "
                         "command on the old state at %s, first on the new at %s",
                         "gang" if target else "split", self.delays[target], last_old, first_new)
        flush_queues(env, self.outside)
        await env.drain(limit=20000)
        self.cases.report(what)
        env.finish()


@cocotb.test()
async def test_gang_drain_around_switch(dut):
    env = FabricEnv(dut, seed=3611, credit_delay=8, cycle_limit=100000)
    await env.start()
    edge = SwitchEdge(env)
    edge.start_load()
    early = knob("MCQ_EDGE_BEFORE", 6)
    late = knob("MCQ_EDGE_AFTER", 3)
    for index, row in enumerate(edge.rows):
        await edge.after_status(row, EDGE_KINDS[index % len(EDGE_KINDS)])
    delay = edge.delay()

    # Sweep the cycles around the switch
    if delay is not None:
        dense = [delay - before for before in EDGE_DENSE]
        offsets = [offset for offset in range(delay - early, delay + late + 1)
                   if offset not in dense]
        for index, offset in enumerate(offset for offset in offsets if abs(offset) >= 2):
            for _ in range(2):
                row = edge.rows[(index + index // LANES) % LANES]
                await edge.at_offset(row, EDGE_KINDS[index % len(EDGE_KINDS)], offset)
    await edge.finish("drain commands around the switch")


@cocotb.test()
async def test_gang_drain_at_switch(dut):
    env = FabricEnv(dut, seed=3612, credit_delay=8, cycle_limit=100000)
    await env.start()
    edge = SwitchEdge(env)
    edge.start_load()
    for index in range(2):
        await edge.after_status(edge.rows[2 * index], EDGE_KINDS[index])
    delay = edge.delay()

    # Meet the switch with every row and command
    # A read shows the switch two or three cycles after a command meets it, so these
    # cycles hold the switch itself.
    if delay is not None:
        for offset in [delay - before for before in EDGE_DENSE]:
            for row in edge.rows:
                for kind in EDGE_KINDS:
                    for _ in range(2):
                        await edge.at_offset(row, kind, offset)
    await edge.finish("drain commands at the switch")
