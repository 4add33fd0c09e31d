"""Directed row drain tests: commit checks, drain of an idle row, drain under light traffic."""

import cocotb
from cocotb.triggers import RisingEdge

from adapter import Adapter, decode_credit, group_slots
from fabric_env import FabricEnv
from mcq_defs import D, MAX_BYTES, MIN_BYTES, MODE_FOUR, MODE_ONE, MODE_TWO
from model import FabricModel
from traffic import stream

DRAIN_LIMIT = 2000
MODE_RESERVED = 3


def row_register(row, offset):
    return D["REG_ROW_BASE"] + D["REG_ROW_STRIDE"] * row + offset


def command(index, *bits):
    value = (1 << D["DRAIN_GO"]) | index
    for bit in bits:
        value |= 1 << bit
    return value


def packed(sizes):
    return sum(size << (8 * cls) for cls, size in enumerate(sizes))


class FieldTap:
    """Credit tap that keeps the mode and epoch of the last word of every port."""

    def __init__(self, env):
        self.last = [None] * env.num_ports
        self.words = [0] * env.num_ports

    def __call__(self, port, word, cycle):
        fields = decode_credit(word)
        if fields["crc_ok"]:
            self.last[port] = (fields["mode"], fields["epoch"])
            self.words[port] += 1
        return word


class RebasedAdapter(Adapter):
    """Adapter restarted after a drain, which takes the first count of each slot as its base."""

    def restart(self):
        super().restart()
        self.based = set()

    def apply_credit(self, word):
        fields = decode_credit(word)
        if self.accepts(fields):
            for (col, cls), count in zip(group_slots(self.mode, fields["group"]), fields["counts"]):
                if (col, cls) not in self.based and cls < self.classes:
                    self.based.add((col, cls))
                    self.saved[col][cls] = count
        return super().apply_credit(word)


async def wait_status(env, row, want):
    start = env.cycle
    while env.cycle - start < DRAIN_LIMIT:
        status = await env.read_reg(D["REG_DRAIN_STATUS"])
        if (status >> row) & 1 == want:
            return status
        await env.cycles(10)
    env.error(f"DRAIN_STATUS bit {row} not {want} within {DRAIN_LIMIT} link cycles")
    return None


async def settle(env, cycles):
    for _ in range(cycles):
        await RisingEdge(env.dut.link_clk)


async def check_commit_refused(env, row, mode, sizes, why):
    await env.write_reg(row_register(row, D["REG_ROW_MODE"]), mode)
    await env.write_reg(row_register(row, D["REG_ROW_REGION"]), packed(sizes))
    await env.write_reg(D["REG_ROW_COMMIT"], command(row))
    error = await env.read_reg(D["REG_COMMIT_ERROR"])
    pending = await env.read_reg(D["REG_ROW_PENDING"])
    if not (error >> row) & 1:
        env.error(f"row {row} commit with {why} not reported in COMMIT_ERROR")
    if (pending >> row) & 1:
        env.error(f"row {row} commit with {why} left pending")
    await env.write_reg(D["REG_COMMIT_ERROR"], 1 << row)
    if (await env.read_reg(D["REG_COMMIT_ERROR"])) & (1 << row):
        env.error(f"COMMIT_ERROR bit {row} not cleared by writing 1")


@cocotb.test()
async def test_drain_idle_commit(dut):
    env = FabricEnv(dut, seed=2101, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    row = 1
    regions = [40, 30, 30, 28]
    tap = FieldTap(env)
    env.credit_tap = tap

    # Refuse bad commits
    env.log.info("drain: checking refused row commits")
    await check_commit_refused(env, row, MODE_RESERVED, [128, 0, 0, 0], "mode 3")
    await check_commit_refused(env, row, MODE_FOUR, [40, 40, 40, 9], "sizes above 128")
    await check_commit_refused(env, row, MODE_TWO, [120, 8, 0, 0], "a class below 10 words")
    await check_commit_refused(env, row, MODE_ONE, [100, 28, 0, 0], "an unused class sized")
    await env.apb.write(D["REG_DRAIN_CTRL"], command(ports), error_expected=True)

    # Commit four classes and expect it pending
    env.log.info("drain: committing four classes %s to row %d", regions, row)
    await env.write_reg(row_register(row, D["REG_ROW_MODE"]), MODE_FOUR)
    await env.write_reg(row_register(row, D["REG_ROW_REGION"]), packed(regions))
    await env.write_reg(D["REG_ROW_COMMIT"], command(row))
    if (await env.read_reg(D["REG_COMMIT_ERROR"])) & (1 << row):
        env.error(f"row {row} commit of four classes refused")
    if not (await env.read_reg(D["REG_ROW_PENDING"])) & (1 << row):
        env.error(f"row {row} commit not pending before the drain")
    await settle(env, 200)
    if (await env.read_reg(D["REG_ROW_PENDING"])) & (1 << row):
        env.log.info("drain: commit still pending without a drain, as expected")
    else:
        env.error(f"row {row} commit applied without a drain")

    # Drain the idle row
    env.log.info("drain: draining idle row %d", row)
    await env.write_reg(D["REG_DRAIN_CTRL"], command(row))
    status = await wait_status(env, row, 1)
    if status is not None and status != 1 << row:
        env.error(f"DRAIN_STATUS {status:#x}, expected only bit {row}")
    if (await env.read_reg(D["REG_ROW_PENDING"])) & (1 << row):
        env.error(f"row {row} commit still pending after the drain")
    if (int(dut.s_axis_tready.value) >> row) & 1:
        env.error(f"ingress {row} tready high while the row is held")

    # Expect the new mode and epoch on the row's credit words only
    await settle(env, 100)
    for port in range(ports):
        want = (MODE_FOUR, 1) if port == row else (MODE_ONE, 0)
        if tap.last[port] != want:
            env.error(f"credit port {port}: last word mode and epoch {tap.last[port]}, "
                      f"expected {want}")
    env.log.info("drain: credit words of row %d carry mode %d epoch 1", row, MODE_FOUR)

    # A second go on the held row reports it drained again, with no commit
    await env.write_reg(D["REG_DRAIN_CTRL"], command(row))
    await wait_status(env, row, 1)
    await settle(env, 100)
    if tap.last[row] != (MODE_FOUR, 1):
        env.error(f"credit port {row}: epoch moved on a drain without a commit")

    # Restart the adapter in four classes and resume
    env.model.mode = MODE_FOUR
    fresh = RebasedAdapter(row, ports, FabricModel(ports, mode=MODE_FOUR), regions, epoch=1)
    env.adapters[row] = fresh
    await env.write_reg(D["REG_DRAIN_CTRL"], command(row, D["DRAIN_RESUME"]))
    await wait_status(env, row, 0)
    await settle(env, 20)
    if not (int(dut.s_axis_tready.value) >> row) & 1:
        env.error(f"ingress {row} tready still low after resume")
    env.log.info("drain: row %d resumed, sending every class", row)

    # Send every class from the row and class 0 from the others
    for index in range(24):
        out = index % ports
        cls = index % 4
        length = env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)
        env.offer(env.new_packet(row, 1 << out, cls, length))
    for src in range(ports):
        if src != row:
            for index in range(4):
                env.offer(env.new_packet(src, 1 << ((src + index) % ports), 0, MAX_BYTES))
    await env.drain(limit=8000)
    env.finish()


@cocotb.test()
async def test_drain_light_traffic(dut):
    env = FabricEnv(dut, seed=2102, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    row = 2
    everyone = list(range(ports))

    # Run light traffic on every row
    start = env.cycle
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.3,
                               start=start, stop=start + 3000))
    await settle(env, 600)

    # Stop the row's adapter, keeping its queued packets, and drain at once
    env.generators[row] = None
    old = env.adapters[row]
    held = [packet for queue in old.voqs.values() for packet in queue]
    old.voqs = {}
    old.order.clear()
    env.log.info("drain: row %d stopped with %d packets in flight, %d held back",
                 row, len(env.inflight[row]), len(held))
    await env.write_reg(D["REG_DRAIN_CTRL"], command(row))
    status = await wait_status(env, row, 1)
    env.log.info("drain: row %d drained at link cycle %d", row, env.cycle)
    if status is not None and status & ~(1 << row):
        env.error(f"DRAIN_STATUS {status:#x} shows rows that were not drained")
    if env.inflight[row]:
        env.error(f"row {row} reported drained with {len(env.inflight[row])} packets "
                  f"still on its link")

    # Expect every count of the row home while it is held
    await settle(env, 300)
    if not old.settled():
        for line in old.shortfall()[:4]:
            env.error(f"adapter {row} short after the drain: {line}")

    # Resume without a commit and send the held packets
    await env.write_reg(D["REG_DRAIN_CTRL"], command(row, D["DRAIN_RESUME"]))
    await wait_status(env, row, 0)
    for packet in held:
        old.enqueue(packet)
    env.log.info("drain: row %d resumed with %d packets", row, len(held))
    await env.drain(limit=20000)
    env.finish()
