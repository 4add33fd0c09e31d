"""Member settings of a gang."""

import cocotb
from cocotb.triggers import RisingEdge

from drain import RowDrain, SettingWatch, commit_command, drain_row, pack_regions
from fabric_env import FabricEnv
from gang import LANES, beats_of
from latency import column_mode, set_column
from mcq_defs import MAX_BYTES, MAX_WORDS, MODE_FOUR, MODE_ONE, MODE_TWO, WORD_BYTES, XP_DEPTH
from mcq_regs import regs
from model import DELIVER_ERRORED, DROP_ERROR
from stats_model import SETTLE
from test_ecc import arm, expect_disarmed, wait_for
from test_gang_cases import send_pairs
from test_gang_contain import Check
from test_gang_traffic import endpoints, ganged_env

GROUP = 1
LEADER = LANES * GROUP
ROWS = list(range(LEADER, LEADER + LANES))
MEMBERS = ROWS[1:]
GROUP_MASK = ((1 << LANES) - 1) << LEADER
DEFAULT_ROW = (MODE_ONE, [XP_DEPTH])
MODE_RESERVED = 3

# Own settings of the group's rows and columns, a threshold of None meaning store-and-forward
ROW_SETTINGS = {
    LEADER: (MODE_TWO, [40, 88]),
    LEADER + 1: (MODE_FOUR, [32, 32, 32, 32]),
    LEADER + 2: DEFAULT_ROW,
    LEADER + 3: (MODE_TWO, [88, 40]),
}
COLUMN_SETTINGS = {
    LEADER: (None, [0x00, 0x30, 0x20, 0x10]),
    LEADER + 1: (2, [0x01, 0x01, 0x02, 0x03]),
    LEADER + 2: (12, [0x00, 0x0A, 0x14, 0x1E]),
    LEADER + 3: (3, [0x28, 0x40, 0x08, 0x04]),
}

# Leader settings committed while the group is ganged
LEADER_ROW_GANGED = DEFAULT_ROW
LEADER_COLUMN_GANGED = (1, [0x00, 0x11, 0x22, 0x33])

# Errored probe sizes in words, into port columns and into the gang
PORT_PROBES = (MAX_WORDS, 3, 2)
GANG_PROBES = (MAX_WORDS, LANES)

# Output that the fill bursts are held at, and link cycles to hold it once full
FILL_OUTPUT = 0
FILL_LIMIT = 3000
FILL_HOLD = 64

# Link cycles after a gang switch by which the sideband words built before it have left
SIDEBAND_SETTLE = 100


def quanta_value(quanta):
    return sum((quantum << regs.COL_QUANTUM_SHIFT(cls)) & regs.COL_QUANTUM_MASK(cls)
               for cls, quantum in enumerate(quanta))


def group_bits(value):
    return [(value >> row) & 1 for row in ROWS]


def errored_outcome(threshold, units):
    """Outcome of a packet with tuser on its last word in a column of this threshold.

    It leaves errored only when a cut-through push came before its end, and
    a packet complete and errored when it becomes eligible is discarded.
    """
    if threshold is None or max(threshold, 1) >= units:
        return DROP_ERROR
    return DELIVER_ERRORED


async def check_shadows(check, rows, columns, what):
    for row, (mode, regions) in rows.items():
        seen = await check.read(regs.REG_ROW_MODE(row))
        check.check(seen == mode, f"{what}: ROW_MODE of row {row} reads {seen:#x}, "
                    f"written {mode:#x}")
        seen = await check.read(regs.REG_ROW_REGION(row))
        check.check(seen == pack_regions(regions), f"{what}: ROW_REGION of row {row} reads "
                    f"{seen:#010x}, written {pack_regions(regions):#010x}")
    for column, (threshold, quanta) in columns.items():
        seen = await check.read(regs.REG_COL_MODE(column))
        check.check(seen == column_mode(threshold), f"{what}: COL_MODE of column {column} "
                    f"reads {seen:#x}, written {column_mode(threshold):#x}")
        seen = await check.read(regs.REG_COL_QUANTA(column))
        check.check(seen == quanta_value(quanta), f"{what}: COL_QUANTA of column {column} "
                    f"reads {seen:#010x}, written {quanta_value(quanta):#010x}")


async def check_row_bits(check, address, name, want, what):
    seen = group_bits(await check.read(address))
    check.check(seen == want, f"{what}: {name} bits of rows {ROWS} read {seen}, expected {want}")
    return seen


async def check_follow(check, want_pending, what):
    """Members read the leader's bit of ROW_EPOCH, ROW_PENDING and DRAIN_STATUS."""
    epochs = group_bits(await check.read(regs.REG_ROW_EPOCH))
    check.check(epochs == [epochs[0]] * LANES, f"{what}: ROW_EPOCH bits of rows {ROWS} read "
                f"{epochs}, expected the leader's bit on every member")
    await check_row_bits(check, regs.REG_ROW_PENDING, "ROW_PENDING", [want_pending] * LANES, what)
    await check_row_bits(check, regs.REG_DRAIN_STATUS, "DRAIN_STATUS", [0] * LANES, what)
    return epochs[0]


async def watch_settings(env):
    await env.cycles(SIDEBAND_SETTLE)
    watch = SettingWatch(env)
    env.credit_tap = watch
    return watch


def expect_settings(env, watch, settings, what):
    """Every good sideband word of each row since the watch began carries (mode, epoch)."""
    env.credit_tap = None
    for row, setting in settings.items():
        watch.expect(row, [setting], what)
    env.log.info("%s: sideband mode and epoch by row %s", what,
                 {row: watch.history[row] for row in settings})


async def fill_and_release(env, sources, what, output=FILL_OUTPUT):
    """Hold one output, send until every region toward it is charged full, then release it.

    A crosspoint that took a region of its own instead of the one the adapter
    charged would refuse words or lose them, so the model sees the outcome.
    """
    sink = env.sinks[output]
    sink.pause = True
    lanes = []
    sent = 0
    for src in sources:
        sender = env.sender(src)
        own = getattr(sender, "lanes", [sender])
        words = beats_of(MAX_WORDS) if env.is_ganged(src) else MAX_WORDS
        for cls in range(sender.classes):
            for _ in range(own[0].region_sizes[cls] // words + 3):
                env.offer(env.new_packet(src, 1 << output, cls, MAX_BYTES))
                sent += 1
        lanes += [(lane, words) for lane in own]

    # Wait until no region has room for another packet
    start = env.cycle
    while not all(lane.free[output][cls] < words for lane, words in lanes
                  for cls in range(lane.classes)):
        if env.cycle - start > FILL_LIMIT:
            short = {(lane.port, cls): lane.free[output][cls] for lane, words in lanes
                     for cls in range(lane.classes) if lane.free[output][cls] >= words}
            env.error(f"{what}: regions toward output {output} not charged full within "
                      f"{FILL_LIMIT} link cycles, free words {short}")
            break
        await RisingEdge(env.dut.link_clk)
    await env.cycles(FILL_HOLD)
    full = {lane.port: [lane.region_sizes[cls] - lane.free[output][cls]
                        for cls in range(lane.classes)] for lane, _ in lanes}
    sink.pause = False
    await env.drain(limit=20000, statistics=False)
    env.log.info("%s: %d packets into held output %d, words charged by row and class %s", what,
                 sent, output, full)


async def probe(env, src, out, words, threshold, what):
    """Send one packet with tuser on its last word and check where it went."""
    packet = env.new_packet(src, 1 << out, 0, WORD_BYTES * words, tuser_word=words - 1)
    env.offer(packet)
    await env.drain(limit=4000, statistics=False)
    await env.cycles(SETTLE)
    units = beats_of(words) if env.is_ganged(out) else words
    want = errored_outcome(threshold, units)
    model = env.model.outcome_at(packet, out)
    if model != want:
        env.error(f"{what}: model predicts {model} for an errored {words}-word packet from "
                  f"{src} to {out}, expected {want}")
    sent = out in packet.delivered
    if sent != (want == DELIVER_ERRORED):
        env.error(f"{what}: errored {words}-word packet {packet.ident} from {src} "
                  f"{'reached' if sent else 'never reached'} output {out}, expected {want}")
    return "sent" if sent else "dropped"


async def probe_columns(env, src, thresholds, sizes, what):
    seen = {}
    for out, threshold in thresholds.items():
        seen[out] = [await probe(env, src, out, words, threshold, what) for words in sizes]
    env.log.info("%s: errored packets of %s words from %d went %s", what, list(sizes), src, seen)


async def gang_round(env, threshold, what):
    """Fill the gang's regions, probe its column and pass clean traffic, on the leader's settings."""
    lead = env.adapters[LEADER]
    watch = await watch_settings(env)
    await fill_and_release(env, [LEADER], what)
    await probe_columns(env, LEADER, {LEADER: threshold}, GANG_PROBES, what)
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    expect_settings(env, watch, {row: (lead.mode, lead.epoch) for row in ROWS}, what)


async def port_round(env, thresholds, what):
    """Fill every row's own regions, probe the columns and pass clean traffic as ports."""
    watch = await watch_settings(env)
    await fill_and_release(env, ROWS, what)
    await probe_columns(env, FILL_OUTPUT, thresholds, PORT_PROBES, what)
    send_pairs(env, endpoints(env), endpoints(env))
    await env.drain(limit=8000)
    expect_settings(env, watch, {row: (env.adapters[row].mode, env.adapters[row].epoch)
                                 for row in ROWS}, what)


# Member settings while ganged and after a split

@cocotb.test()
async def test_gang_member_settings(dut):
    env = FabricEnv(dut, seed=3801, credit_delay=8, cycle_limit=200000)
    env.stats_every_port = True
    await env.start()
    check = Check(env)

    # Give every row and column of the group settings of its own
    for row, (mode, regions) in ROW_SETTINGS.items():
        if (mode, regions) != DEFAULT_ROW:
            await drain_row(env, row, mode, regions)
    for column, (threshold, quanta) in COLUMN_SETTINGS.items():
        await set_column(env, column, threshold, quanta)
    await check_shadows(check, ROW_SETTINGS, COLUMN_SETTINGS, "as ports")
    drained = [int(ROW_SETTINGS[row] != DEFAULT_ROW) for row in ROWS]
    await check_row_bits(check, regs.REG_ROW_EPOCH, "ROW_EPOCH", drained, "as ports")
    own_thresholds = {column: threshold for column, (threshold, _) in COLUMN_SETTINGS.items()}
    await port_round(env, own_thresholds, "as ports")

    # Gang the group and expect the leader's settings on every lane
    await env.set_gangs(1 << GROUP)
    what = "ganged"
    await check_shadows(check, ROW_SETTINGS, COLUMN_SETTINGS, what)
    epoch = await check_follow(check, 0, what)
    await gang_round(env, COLUMN_SETTINGS[LEADER][0], what)

    # Commit new leader settings while ganged, the row through a drain of the gang
    what = "leader committed while ganged"
    await set_column(env, LEADER, *LEADER_COLUMN_GANGED)
    pending = await check.read(regs.REG_COL_PENDING)
    check.check(pending == 0, f"{what}: COL_PENDING reads {pending:#x}")
    drain = RowDrain(env, LEADER, *LEADER_ROW_GANGED)
    await drain.check_epoch()
    await drain.stop()
    await drain.write_commit()
    await check_row_bits(check, regs.REG_ROW_PENDING, "ROW_PENDING", [1] * LANES, what)
    await drain.start()
    await drain.wait()
    await check_row_bits(check, regs.REG_DRAIN_STATUS, "DRAIN_STATUS", [1] * LANES, what)
    await check_row_bits(check, regs.REG_ROW_EPOCH, "ROW_EPOCH", [epoch ^ 1] * LANES, what)
    await check_row_bits(check, regs.REG_ROW_PENDING, "ROW_PENDING", [0] * LANES, what)
    drain.reset_adapter()
    await drain.wait_base()
    await drain.resume()
    await check_follow(check, 0, what)

    # The leader keeps what it committed after the split, and the members return to their own
    rows_now = {**ROW_SETTINGS, LEADER: LEADER_ROW_GANGED}
    columns_now = {**COLUMN_SETTINGS, LEADER: LEADER_COLUMN_GANGED}
    await check_shadows(check, rows_now, columns_now, what)
    await gang_round(env, LEADER_COLUMN_GANGED[0], what)

    # Split the group and expect each member back on its own settings
    await env.set_gangs(0)
    what = "split"
    await check_shadows(check, rows_now, columns_now, what)
    await check_row_bits(check, regs.REG_ROW_PENDING, "ROW_PENDING", [0] * LANES, what)
    await check_row_bits(check, regs.REG_DRAIN_STATUS, "DRAIN_STATUS", [0] * LANES, what)
    epochs = group_bits(await env.read_reg(regs.REG_ROW_EPOCH))
    env.log.info("%s: ROW_EPOCH bits of rows %s read %s", what, ROWS, epochs)
    for row in ROWS:
        mode, regions = rows_now[row]
        adapter = env.adapters[row]
        if (adapter.mode, adapter.region_sizes) != (mode, regions):
            env.error(f"{what}: adapter of row {row} reset to mode {adapter.mode} regions "
                      f"{adapter.region_sizes}, expected {mode} {regions}")
    await port_round(env, {column: threshold for column, (threshold, _) in columns_now.items()},
                     what)
    env.log.info("member settings: %d register checks, %d failed", check.checks, check.failures)
    env.finish()


# Row and column commits naming a member of an active gang

async def drain_after_split(env, row, mode, regions):
    """Drain a split member row without a commit and reset its adapter to the settings given.

    The drain does not wait for a sideband word of the row's epoch first,
    because the row may still show the mode it had before its commit was
    applied, which the adapter cannot take. The row has been idle since the
    split, so no word of two drains ago is still on its way.
    """
    drain = RowDrain(env, row, mode, regions, commit=False)
    await drain.stop()
    await drain.start()
    await drain.wait()
    drain.reset_adapter()
    await drain.wait_base()
    await drain.resume()
    return drain


@cocotb.test()
async def test_gang_member_commit(dut):
    env = FabricEnv(dut, seed=3802, credit_delay=8, cycle_limit=200000)
    env.stats_every_port = True
    await env.start()
    check = Check(env)
    lead_threshold = 1
    await drain_row(env, LEADER, *ROW_SETTINGS[LEADER])
    await set_column(env, LEADER, lead_threshold)
    own_epoch = (await env.read_reg(regs.REG_ROW_EPOCH) >> (LEADER + 1)) & 1
    await env.set_gangs(1 << GROUP)
    await gang_round(env, lead_threshold, "before the member commits")

    # Commit a member row, which is taken without PSLVERR
    what = "member commits"
    row = LEADER + 1
    row_committed = (MODE_FOUR, [32, 32, 32, 32])
    await check.write(regs.REG_ROW_MODE(row), row_committed[0])
    await check.write(regs.REG_ROW_REGION(row), pack_regions(row_committed[1]))
    await check.write(regs.REG_ROW_COMMIT, commit_command(row))
    await check_row_bits(check, regs.REG_ROW_PENDING, "ROW_PENDING", [0] * LANES, what)
    await check_row_bits(check, regs.REG_COMMIT_ERROR, "COMMIT_ERROR", [0] * LANES, what)

    # Commit mode 3 to another member row, which the row checks refuse
    refused = LEADER + 2
    await check.write(regs.REG_ROW_MODE(refused), MODE_RESERVED)
    await check.write(regs.REG_ROW_COMMIT, commit_command(refused))
    want = [int(index == refused) for index in ROWS]
    await check_row_bits(check, regs.REG_COMMIT_ERROR, "COMMIT_ERROR", want, what)
    await check_row_bits(check, regs.REG_ROW_PENDING, "ROW_PENDING", [0] * LANES, what)
    await check.write(regs.REG_COMMIT_ERROR, 1 << refused)
    await check_row_bits(check, regs.REG_COMMIT_ERROR, "COMMIT_ERROR", [0] * LANES, what)
    await check.write(regs.REG_ROW_MODE(refused), MODE_ONE)

    # Commit a member column, taken at once, and one with a zero quantum, refused
    column = LEADER + 1
    column_threshold = 2
    await check.write(regs.REG_COL_MODE(column), column_mode(column_threshold))
    await check.write(regs.REG_COL_COMMIT, commit_command(column))
    env.model.set_column(column, True, column_threshold)
    pending = await check.read(regs.REG_COL_PENDING)
    check.check(pending == 0, f"{what}: COL_PENDING reads {pending:#x}")
    kept = LEADER + 2
    await check.write(regs.REG_COL_MODE(kept), column_mode(1))
    await check.write(regs.REG_COL_QUANTA(kept), quanta_value([0x28, 0x28, 0x00, 0x28]))
    await check.write(regs.REG_COL_COMMIT, commit_command(kept), refused=True)
    env.log.info("%s: row %d and column %d committed, row %d and column %d refused", what, row,
                 column, refused, kept)

    # Expect the gang unchanged, also across a drain of the gang with the member commit pending
    await gang_round(env, lead_threshold, "after the member commits")
    await drain_row(env, LEADER, commit=False)
    await check_follow(check, 0, "gang drained after the member commits")
    await gang_round(env, lead_threshold, "gang drained after the member commits")

    # Split, and expect the committed member on its new settings and the refused ones on their own
    await env.set_gangs(0)
    what = "split after the member commits"

    # Expect the split to have applied the member's commit with its own epoch kept
    watch = await watch_settings(env)
    await env.cycles(SIDEBAND_SETTLE)
    env.credit_tap = None
    pending = (await env.read_reg(regs.REG_ROW_PENDING) >> row) & 1
    check.check(pending == 0, f"{what}: ROW_PENDING bit of row {row} reads {pending} after the "
                f"split")
    watch.expect(row, [(row_committed[0], own_epoch)], what)
    env.log.info("%s: row %d before its drain shows ROW_PENDING %d, sideband mode and epoch %s",
                 what, row, pending, watch.history[row])
    await drain_after_split(env, row, *row_committed)
    await check_row_bits(check, regs.REG_ROW_PENDING, "ROW_PENDING", [0] * LANES, what)
    await check_row_bits(check, regs.REG_COMMIT_ERROR, "COMMIT_ERROR", [0] * LANES, what)
    thresholds = {LEADER: lead_threshold, column: column_threshold, kept: None, LEADER + 3: None}
    await port_round(env, thresholds, what)
    env.log.info("member commits: %d register checks, %d failed", check.checks, check.failures)
    env.finish()


# Errors injected into pads in the port columns of an input gang

async def expect_quiet(env, column, what):
    """No ECC count, cause or irq after an error that no read sees."""
    await env.cycles(SETTLE)
    status = await env.read_reg(regs.REG_INT_STATUS)
    if status:
        env.error(f"{what}: INT_STATUS reads {status:#04x}, expected 0")
    for _ in range(4):
        await RisingEdge(env.dut.core_clk)
    if int(env.dut.irq.value):
        env.error(f"{what}: irq high with every cause enabled and none set")
    counters = {"ECC_CORR": regs.REG_ECC_CORR, "ECC_UNCORR": regs.REG_ECC_UNCORR}
    for name in ("ECC_DATA_CORR", "ECC_DATA_UNCORR"):
        counters[f"{name} of column {column}"] = env.stats_address(column, name)
    for name, address in counters.items():
        seen = await env.read_reg(address)
        if seen:
            env.error(f"{what}: {name} reads {seen}, expected 0")


@cocotb.test()
async def test_gang_pad_ecc(dut):
    env = await ganged_env(dut, 3803, 1 << GROUP, credit_delay=8, cycle_limit=60000)
    env.stats_every_port = True
    await env.write_reg(regs.REG_INT_STATUS, regs.INT_MASK)
    await env.write_reg(regs.REG_INT_ENABLE, regs.INT_MASK)
    kinds = (("single data error", regs.INJECT_TARGET_DATA, False),
             ("double data error", regs.INJECT_TARGET_DATA, True),
             ("side parity error", regs.INJECT_TARGET_SIDE, False))

    # Arm a member lane whose first word of a one-beat packet is a pad
    cases = 0
    for words in range(1, LANES):
        for lane in range(words, LANES):
            for name, target, double in kinds:
                out = cases % LEADER
                row = LEADER + lane
                data_lane = cases % LANES
                what = (f"{name} in the pad of lane {lane}, {words}-word packet, crosspoint "
                        f"({row}, {out})")
                await arm(env, row, out, target, data_lane, double)
                packet = env.new_packet(LEADER, 1 << out, 0, WORD_BYTES * words)
                env.offer(packet)
                await wait_for(env, lambda: out in packet.delivered, 2000,
                               f"packet {packet.ident} at output {out}")
                await expect_disarmed(env, what)
                await expect_quiet(env, out, what)
                env.log.info("pad ECC: %s, packet %d delivered intact", what, packet.ident)
                cases += 1

    # Pass clean traffic through the same crosspoints and compare every counter
    send_pairs(env, endpoints(env), endpoints(env), count=2)
    await env.drain(limit=8000)
    env.log.info("pad ECC: %d errors in pads, none counted", cases)
    env.finish()
