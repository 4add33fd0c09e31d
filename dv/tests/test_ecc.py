"""Memory errors injected through ECC_INJECT."""

import cocotb
from cocotb.triggers import RisingEdge

from drain import drain_row
from fabric_env import FabricEnv
from mcq_defs import D, MAX_BYTES, MIN_BYTES, XP_DEPTH
from mcq_regs import regs
from model import ident_of
from stats_model import SETTLE

ARM = regs.INJECT_ARM
LANE_W = D["LANE_W"]
WRITTEN_LIMIT = 400


def inject_value(row, column, target, lane=0, double=False):
    value = ARM | (row << regs.INJECT_ROW_SHIFT) | (column << regs.INJECT_COL_SHIFT)
    value |= target << regs.INJECT_TARGET_SHIFT
    value |= lane << regs.INJECT_LANE_SHIFT
    if double:
        value |= regs.INJECT_DOUBLE
    return value


async def arm(env, row, column, target, lane=0, double=False):
    value = inject_value(row, column, target, lane, double)
    await env.write_reg(regs.REG_ECC_INJECT, value)
    seen = await env.read_reg(regs.REG_ECC_INJECT)
    if not seen & ARM:
        env.error(f"ECC_INJECT reads {seen:#010x} right after arming with {value:#010x}")


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            env.error(f"{what} not seen within {limit} link cycles")
            return False
        await RisingEdge(env.dut.link_clk)
    return True


async def expect_disarmed(env, what):
    seen = await env.read_reg(regs.REG_ECC_INJECT)
    if seen & ARM:
        env.error(f"{what}: ECC_INJECT still armed ({seen:#010x}) after the write it corrupts")


async def expect_cause(env, cause, name):
    status = await env.read_reg(regs.REG_INT_STATUS)
    if not status & cause:
        env.error(f"{name} cause not set (INT_STATUS {status:#04x})")
    await env.write_reg(regs.REG_INT_STATUS, cause)


# Send one packet through an armed crosspoint and wait for it at the output
async def send_through(env, row, column, length=MAX_BYTES):
    packet = env.new_packet(row, 1 << column, 0, length)
    env.offer(packet)
    await wait_for(env, lambda: column in packet.delivered, 2000,
                   f"packet {packet.ident} at output {column}")
    return packet


def report(env, packet, column, kind):
    late = packet.delivered.get(column, env.cycle) + SETTLE
    env.stats.ecc_event(column, kind, packet.sent_cycle, late)


def pick_pair(env):
    row = env.rng.randrange(env.num_ports)
    column = env.rng.randrange(env.num_ports)
    return row, column


@cocotb.test()
async def test_ecc_data_single(dut):
    env = FabricEnv(dut, seed=2201, credit_delay=8, cycle_limit=20000)
    await env.start()
    for lane in range(D["LANES"]):
        row, column = pick_pair(env)
        await arm(env, row, column, regs.INJECT_TARGET_DATA, lane)
        env.log.info("ECC: single data error in lane %d of crosspoint (%d, %d)", lane, row, column)
        packet = await send_through(env, row, column)
        report(env, packet, column, "data_corr")
        await expect_disarmed(env, f"lane {lane} single")
        await expect_cause(env, regs.INT_CORRECTED, "CORRECTED")
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_ecc_data_double(dut):
    env = FabricEnv(dut, seed=2202, credit_delay=8, cycle_limit=20000)
    await env.start()

    # Lane 0 holds the header mask, so the double error goes to lanes 1 to 3
    for lane in range(1, D["LANES"]):
        row, column = pick_pair(env)
        await arm(env, row, column, regs.INJECT_TARGET_DATA, lane, double=True)
        env.log.info("ECC: double data error in lane %d of crosspoint (%d, %d)", lane, row, column)
        packet = env.new_packet(row, 1 << column, 0, MAX_BYTES)
        stored = list(packet.words[:packet.declared_words])
        stored[0] ^= 3 << (LANE_W * lane)
        packet.altered[column] = (stored, True)

        # Lane 2 holds the testbench identity, so find the packet by its flipped one too
        alias = ident_of(stored[0])
        if alias != packet.ident:
            env.scoreboard.aliases[alias] = packet
            env.next_ident = max(env.next_ident, alias + 1)
        env.offer(packet)
        await wait_for(env, lambda: column in packet.delivered, 2000,
                       f"packet {packet.ident} at output {column}")
        report(env, packet, column, "data_uncorr")
        await expect_disarmed(env, f"lane {lane} double")
        await expect_cause(env, regs.INT_DATA_UNCORR, "DATA_UNCORR")
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_ecc_side_parity(dut):
    env = FabricEnv(dut, seed=2203, credit_delay=8, cycle_limit=20000)
    await env.start()
    for length in (MIN_BYTES, MAX_BYTES):
        row, column = pick_pair(env)
        await arm(env, row, column, regs.INJECT_TARGET_SIDE)
        env.log.info("ECC: side parity error in crosspoint (%d, %d), %d-byte packet", row,
                     column, length)
        packet = env.new_packet(row, 1 << column, 0, length)
        packet.altered[column] = (list(packet.words[:packet.declared_words]), True)
        env.offer(packet)
        await wait_for(env, lambda: column in packet.delivered, 2000,
                       f"packet {packet.ident} at output {column}")
        report(env, packet, column, "data_uncorr")
        await expect_disarmed(env, "side bits")
        await expect_cause(env, regs.INT_DATA_UNCORR, "DATA_UNCORR")
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_ecc_desc_single(dut):
    env = FabricEnv(dut, seed=2204, credit_delay=8, cycle_limit=20000)
    await env.start()
    for length in (MIN_BYTES, 100, MAX_BYTES):
        row, column = pick_pair(env)
        await arm(env, row, column, regs.INJECT_TARGET_DESC)
        env.log.info("ECC: single descriptor error in crosspoint (%d, %d), %d-byte packet", row,
                     column, length)
        packet = await send_through(env, row, column, length)
        report(env, packet, column, "desc_corr")
        await expect_disarmed(env, "descriptor single")
        await expect_cause(env, regs.INT_CORRECTED, "CORRECTED")

    # Follow with more packets through the same crosspoint
    for _ in range(4):
        env.offer(env.new_packet(row, 1 << column, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_ecc_desc_double(dut):
    env = FabricEnv(dut, seed=2205, credit_delay=8, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    row, column = pick_pair(env)
    other_row = (row + 1) % ports
    other_column = (column + 1) % ports

    # Push two packets while the output is held, then corrupt the next descriptor
    sink = env.sinks[column]
    sink.pause = True
    pushed = [env.new_packet(row, 1 << column, 0, MAX_BYTES) for _ in range(2)]
    for packet in pushed:
        env.offer(packet)
    await wait_for(env, lambda: all(packet.in_cycle is not None for packet in pushed), 500,
                   "pushed packets through the input")
    await env.cycles(40)
    await arm(env, row, column, regs.INJECT_TARGET_DESC, double=True)
    stuck = [env.new_packet(row, 1 << column, 0, MAX_BYTES) for _ in range(2)]
    for packet in stuck:
        packet.discard[column] = (None, True)
        env.offer(packet)
    await wait_for(env, lambda: all(packet.in_cycle is not None for packet in stuck), 500,
                   "stopped packets through the input")
    env.log.info("ECC: double descriptor error in crosspoint (%d, %d) after packets %s, "
                 "stopping packets %s", row, column, [packet.ident for packet in pushed],
                 [packet.ident for packet in stuck])

    # Release the output and expect only the pushed packets
    await env.cycles(100)
    sink.pause = False
    await wait_for(env, lambda: all(column in packet.delivered for packet in pushed), 2000,
                   "pushed packets at the output")
    await env.cycles(400)
    for packet in stuck:
        if packet.delivered:
            env.error(f"packet {packet.ident} behind the bad descriptor reached the output")
    env.stats.ecc_event(column, "desc_uncorr", stuck[0].sent_cycle, env.cycle)
    await expect_disarmed(env, "descriptor double")
    await expect_cause(env, regs.INT_DESC_UNCORR, "DESC_UNCORR")

    # Expect the neighbours of the crosspoint to run on
    for src, out in ((row, other_column), (other_row, column)):
        for _ in range(3):
            env.offer(env.new_packet(src, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await wait_for(env, lambda: env.scoreboard.outstanding() == 0, 2000, "neighbour traffic")

    # Recover the row by a drain with discard and an adapter reset
    await drain_row(env, row, discard=True, commit=True, in_step=False)
    env.log.info("ECC: row %d recovered by a drain with discard", row)
    for out in range(ports):
        for _ in range(2):
            env.offer(env.new_packet(row, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await env.drain(limit=6000)
    late = [packet.ident for packet in env.scoreboard.packets.values()
            if packet.src == row and packet.sent_cycle > stuck[-1].sent_cycle
            and column in packet.outputs(ports) and column not in packet.delivered]
    if late:
        env.error(f"packets {late} through the recovered crosspoint not delivered")
    env.finish()


@cocotb.test()
async def test_ecc_inject_refused(dut):
    env = FabricEnv(dut, seed=2206, credit_delay=8, cycle_limit=20000)
    await env.start()
    cases = [("target 3", inject_value(0, 0, 3))]
    if env.num_ports < 32:
        data = regs.INJECT_TARGET_DATA
        cases.append(("row out of range", inject_value(env.num_ports, 0, data)))
        cases.append(("column out of range", inject_value(0, env.num_ports, data)))
    # The APB master fails the test itself if PSLVERR does not come
    for name, value in cases:
        await env.apb.write(regs.REG_ECC_INJECT, value, error_expected=True)
        env.log.info("ECC: write with %s refused with PSLVERR", name)
        seen = await env.read_reg(regs.REG_ECC_INJECT)
        if seen & ARM:
            env.error(f"ECC_INJECT armed ({seen:#010x}) after a refused write with {name}")

    # Expect clean traffic after the refused writes
    for src in range(env.num_ports):
        env.offer(env.new_packet(src, 1 << src, 0, MAX_BYTES))
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_ecc_inject_rewrite(dut):
    env = FabricEnv(dut, seed=2207, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports

    # Rewrite ECC_INJECT at a sweep of offsets around the corruption of the armed setting
    outcomes = {}
    for trial, offset in enumerate(range(0, 16, 2)):
        row, column = pick_pair(env)
        new_row = (row + 1) % ports
        new_column = column if trial % 2 else (column + 1) % ports
        await arm(env, row, column, regs.INJECT_TARGET_DATA, 0)
        corrected = env.stats_address(column, "ECC_DATA_CORR")
        before = await env.read_reg(corrected)
        first = env.new_packet(row, 1 << column, 0, MAX_BYTES)
        env.offer(first)
        await wait_for(env, lambda: env.in_words[row] or first.in_cycle is not None, 500,
                       f"first word of packet {first.ident} at input {row}")
        await env.cycles(offset)
        setting = inject_value(new_row, new_column, regs.INJECT_TARGET_DATA, 1)
        await env.write_reg(regs.REG_ECC_INJECT, setting)
        seen = await env.read_reg(regs.REG_ECC_INJECT)
        if seen != setting:
            env.error(f"rewrite {offset} link cycles after the first word: ECC_INJECT reads "
                      f"{seen:#010x}, written {setting:#010x}")

        # Let the first packet out, corrupted under the old setting or not
        await wait_for(env, lambda: column in first.delivered, 2000,
                       f"packet {first.ident} at output {column}")
        env.stats.ecc_event(column, "data_corr", first.sent_cycle,
                            first.delivered.get(column, env.cycle) + SETTLE, certain=False)
        await env.cycles(SETTLE)
        old_setting = (await env.read_reg(corrected) - before) % (1 << 32)
        outcomes[old_setting] = outcomes.get(old_setting, 0) + 1
        seen = await env.read_reg(regs.REG_ECC_INJECT)
        if not seen & ARM:
            env.error(f"rewrite {offset} link cycles after the first word: arm bit cleared "
                      f"before any write into crosspoint ({new_row}, {new_column})")

        # Expect the new setting to corrupt exactly one later word
        packet = await send_through(env, new_row, new_column)
        report(env, packet, new_column, "data_corr")
        await expect_disarmed(env, f"rewrite at offset {offset}")
        await send_through(env, new_row, new_column)
        env.log.info("ECC: rewrite %d link cycles after the first word into (%d, %d), %d "
                     "word corrupted under the old setting, new setting (%d, %d) corrupted "
                     "packet %d", offset, row, column, old_setting, new_row, new_column,
                     packet.ident)
        await expect_cause(env, regs.INT_CORRECTED, "CORRECTED")
    env.log.info("ECC: corrections under the old setting by count %s", outcomes)
    if set(outcomes) - {0, 1}:
        env.error(f"more than one word corrupted under one arming: {outcomes}")
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_counter_writes_ignored(dut):
    env = FabricEnv(dut, seed=2208, credit_delay=8, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    row, column = pick_pair(env)

    # Make the counters of one row and column nonzero
    await arm(env, row, column, regs.INJECT_TARGET_DATA, 2)
    packet = await send_through(env, row, column)
    report(env, packet, column, "data_corr")
    for src in range(ports):
        env.offer(env.new_packet(src, 1 << column, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await env.drain(limit=4000)

    # Leave a residence on the column since MAX_RES was last read
    late = env.new_packet(row, 1 << column, 0, MAX_BYTES)
    env.offer(late)
    await wait_for(env, lambda: column in late.delivered, 2000, f"packet {late.ident}")

    # Write every counter of the pair, the switch-wide counters and read-only registers
    counters = set(env.stats.all_addresses(row, D["CLASSES"]))
    counters |= set(env.stats.all_addresses(column, D["CLASSES"]))
    counters |= {env.stats_address(port, name, cls) for port in (row, column)
                 for cls in range(D["CLASSES"]) for name in ("IN_BYTES_HI", "OUT_BYTES_HI")}
    counters |= {env.stats_address(column, "MAX_RES"), regs.REG_ECC_CORR, regs.REG_ECC_UNCORR,
                 regs.REG_CREDIT_VIOL, regs.REG_PROTO_ERRORS}
    for address in sorted(counters):
        await env.apb.write(address, 0)
    parameters = (ports << regs.PARAM_PORTS_SHIFT) | (XP_DEPTH << regs.PARAM_XP_WORDS_SHIFT)
    fixed = {regs.REG_ID: regs.ID_VALUE, regs.REG_PARAM: parameters,
             regs.REG_ROW_PENDING: 0, regs.REG_DRAIN_STATUS: 0, regs.REG_GLOBAL_PENDING: 0}
    for address in fixed:
        await env.apb.write(address, 0xFFFFFFFF)
    env.log.info("counters: wrote zero to %d counters and ones to %d read-only registers, no "
                 "PSLVERR", len(counters), len(fixed))

    # Expect the read-only registers unchanged and the counters as the model has them
    for address, want in fixed.items():
        seen = await env.read_reg(address)
        if seen != want:
            env.error(f"register {address:#05x} reads {seen:#010x} after a write, expected "
                      f"{want:#010x}")
    await env.drain(limit=4000)
    env.finish()
