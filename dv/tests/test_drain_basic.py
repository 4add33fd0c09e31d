"""Directed containment tests: commit checks, row drains, input disable, head-of-line timeout."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamFrame

from adapter import Adapter, decode_credit, group_count, group_slots
from drain import command, commit_command, pack_regions
from fabric_env import FabricEnv
from mcq_defs import MAX_BYTES, MIN_BYTES, MODE_FOUR, MODE_ONE, MODE_TWO
from mcq_regs import regs
from model import DROP_DISABLED, DROP_ERROR, FabricModel
from stats_model import TIMEOUT
from traffic import stream, wait_accepted

DRAIN_LIMIT = 2000
IDLE_DRAIN_CYCLES = 40
READ_CYCLES = 4
MODE_RESERVED = 3
PROTOCOL = regs.INT_PROTOCOL
LINK_LOSS = regs.INT_LINK_LOSS


class FieldTap:
    """Credit tap that keeps the mode and epoch of the last word of every port.

    It also reports any word whose group is out of range for the mode it carries.
    """

    def __init__(self, env):
        self.env = env
        self.last = [None] * env.num_ports
        self.words = [0] * env.num_ports

    def __call__(self, port, word, cycle):
        fields = decode_credit(word)
        if fields["crc_ok"]:
            self.last[port] = (fields["mode"], fields["epoch"])
            self.words[port] += 1
            if fields["group"] >= group_count(fields["mode"], self.env.num_ports):
                self.env.error(f"credit port {port}: word {word:#018x} has group "
                               f"{fields['group']} in mode {fields['mode']}")
        return word


class RebasedAdapter(Adapter):
    """Adapter restarted after a drain, which takes the first count of each slot as its base.

    It sends to a crosspoint only once it holds a base for it.
    """

    def restart(self):
        super().restart()
        self.based = set()

    def has_credit(self, packet, words):
        if words and any((col, packet.cls) not in self.based
                         for col in packet.outputs(self.num_ports)):
            return False
        return super().has_credit(packet, words)

    def all_based(self):
        return len(self.based) == self.num_ports * self.classes

    def apply_credit(self, word):
        fields = decode_credit(word)
        if self.accepts(fields):
            for (col, cls), count in zip(group_slots(self.mode, fields["group"]), fields["counts"]):
                if (col, cls) not in self.based and cls < self.classes:
                    self.based.add((col, cls))
                    self.saved[col][cls] = count
                    self.blocked = False
        return super().apply_credit(word)


async def read_epoch(env, row):
    return (await env.read_reg(regs.REG_ROW_EPOCH) >> row) & 1


async def rebase(env, row, mode=None, regions=None, limit=400):
    """Restart the row's adapter in the row's current epoch and wait for its bases.

    Packets queued or still waiting at the port stay charged, because they
    have not been written and their departures come after the base.
    """
    old = env.adapters[row]
    mode = old.mode if mode is None else mode
    regions = old.region_sizes if regions is None else regions
    epoch = await read_epoch(env, row)
    model = old.model if mode == old.mode else FabricModel(env.num_ports, mode=mode)
    fresh = RebasedAdapter(row, env.num_ports, model, regions, credit_delay=old.credit_delay,
                           epoch=epoch)
    fresh.voqs = old.voqs
    fresh.order = old.order
    for packet in env.inflight[row]:
        fresh.charge(packet, packet.charge)
    env.adapters[row] = fresh
    start = env.cycle
    while not fresh.all_based():
        if env.cycle - start > limit:
            env.error(f"adapter {row} has no base for every crosspoint in epoch {epoch} "
                      f"{limit} link cycles after the drain")
            break
        await RisingEdge(env.dut.link_clk)
    env.log.info("rebase: adapter %d restarted in epoch %d, based after %d link cycles",
                 row, epoch, env.cycle - start)
    return fresh


async def wait_status(env, row, want):
    start = env.cycle
    while env.cycle - start < DRAIN_LIMIT:
        status = await env.read_reg(regs.REG_DRAIN_STATUS)
        if (status >> row) & 1 == want:
            return status
        await env.cycles(10)
    env.error(f"DRAIN_STATUS bit {row} not {want} within {DRAIN_LIMIT} link cycles")
    return None


async def count_core_cycles(dut, counter):
    while True:
        await RisingEdge(dut.core_clk)
        counter[0] += 1


async def timed_idle_drain(env, row):
    """Drain an idle row and check the status bit within the idle bound."""
    counter = [0]
    task = cocotb.start_soon(count_core_cycles(env.dut, counter))
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
    start = counter[0]
    status = await env.read_reg(regs.REG_DRAIN_STATUS)
    if (status >> row) & 1:
        env.error(f"DRAIN_STATUS bit {row} set in the first read after go")
    while not (status >> row) & 1 and counter[0] - start < DRAIN_LIMIT:
        status = await env.read_reg(regs.REG_DRAIN_STATUS)
    elapsed = counter[0] - start
    task.cancel()
    env.log.info("drain: idle row %d drained within %d core cycles of go", row, elapsed)
    if elapsed > IDLE_DRAIN_CYCLES + READ_CYCLES:
        env.error(f"idle row {row} drained after {elapsed} core cycles, bound "
                  f"{IDLE_DRAIN_CYCLES} plus one read")
    return status


async def settle(env, cycles):
    for _ in range(cycles):
        await RisingEdge(env.dut.link_clk)


async def check_commit_refused(env, row, mode, sizes, why):
    await env.write_reg(regs.REG_ROW_MODE(row), mode)
    await env.write_reg(regs.REG_ROW_REGION(row), pack_regions(sizes))
    await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
    error = await env.read_reg(regs.REG_COMMIT_ERROR)
    pending = await env.read_reg(regs.REG_ROW_PENDING)
    if not (error >> row) & 1:
        env.error(f"row {row} commit with {why} not reported in COMMIT_ERROR")
    if (pending >> row) & 1:
        env.error(f"row {row} commit with {why} left pending")
    await env.write_reg(regs.REG_COMMIT_ERROR, 1 << row)
    if (await env.read_reg(regs.REG_COMMIT_ERROR)) & (1 << row):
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
    # A row index past the port count exists only below 32 ports
    if ports <= regs.DRAIN_INDEX_MASK >> regs.DRAIN_INDEX_SHIFT:
        await env.apb.write(regs.REG_DRAIN_CTRL, command(ports), error_expected=True)

    # Commit four classes and expect it pending
    env.log.info("drain: committing four classes %s to row %d", regions, row)
    await env.write_reg(regs.REG_ROW_MODE(row), MODE_FOUR)
    await env.write_reg(regs.REG_ROW_REGION(row), pack_regions(regions))
    await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
    if (await env.read_reg(regs.REG_COMMIT_ERROR)) & (1 << row):
        env.error(f"row {row} commit of four classes refused")
    if not (await env.read_reg(regs.REG_ROW_PENDING)) & (1 << row):
        env.error(f"row {row} commit not pending before the drain")
    await settle(env, 200)
    if (await env.read_reg(regs.REG_ROW_PENDING)) & (1 << row):
        env.log.info("drain: commit still pending without a drain, as expected")
    else:
        env.error(f"row {row} commit applied without a drain")

    # Drain the idle row
    env.log.info("drain: draining idle row %d", row)
    status = await timed_idle_drain(env, row)
    if status is not None and status != 1 << row:
        env.error(f"DRAIN_STATUS {status:#x}, expected only bit {row}")
    if (await env.read_reg(regs.REG_ROW_PENDING)) & (1 << row):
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

    # A second go on the held row drains it again and toggles the epoch with no commit
    await timed_idle_drain(env, row)
    await settle(env, 100)
    epoch = await read_epoch(env, row)
    if epoch != 0 or tap.last[row] != (MODE_FOUR, epoch):
        env.error(f"credit port {row}: mode and epoch {tap.last[row]}, ROW_EPOCH bit {epoch}, "
                  f"after a drain without a commit, expected {(MODE_FOUR, 0)}")

    # Restart the adapter in four classes and resume
    env.model.mode = MODE_FOUR
    await rebase(env, row, MODE_FOUR, regions)
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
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
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.4,
                               start=start, stop=start + 3000))
    await settle(env, 603)

    # Stop the row's adapter, keeping its queued packets, and drain at once
    env.generators[row] = None
    old = env.adapters[row]
    held = [packet for queue in old.voqs.values() for packet in queue]
    old.voqs = {}
    old.order.clear()
    env.log.info("drain: row %d stopped with %d packets in flight, %d held back",
                 row, len(env.inflight[row]), len(held))

    # Let the link finish the charged packets, then drain while they are inside
    while env.inflight[row] or not env.sources[row].idle():
        await RisingEdge(dut.link_clk)
    inside = [packet for packet in env.scoreboard.packets.values()
              if packet.src == row and set(packet.outputs(ports)) - set(packet.delivered)]
    env.log.info("drain: go with %d packets of row %d not yet delivered", len(inside), row)
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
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

    # Resume without a commit in the new epoch and send the held packets
    fresh = await rebase(env, row)
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
    await wait_status(env, row, 0)
    for packet in held:
        fresh.enqueue(packet)
    env.log.info("drain: row %d resumed with %d packets", row, len(held))
    await env.drain(limit=20000)
    env.finish()


def send_uncharged(env, packet):
    """Put a packet on the link that the adapter never charged and the switch must drop."""
    packet.outcome = env.model.predict(packet)
    packet.sent_cycle = env.cycle
    env.scoreboard.expect(packet)
    env.inflight[packet.src].append(packet)
    env.sources[packet.src].send_nowait(AxiStreamFrame(tdata=list(packet.words),
                                                       tuser=list(packet.tuser)))


@cocotb.test()
async def test_input_disable(dut):
    env = FabricEnv(dut, seed=2103, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    everyone = (1 << ports) - 1
    row = 0
    out = 1 % ports

    # Disable the input while its packet is on the link
    env.log.info("disable: closing an open packet of input %d", row)
    adapter = env.adapters[row]
    victim = env.new_packet(row, 1 << out, 0, MAX_BYTES)
    adapter.charge(victim, env.model.charge(victim))
    victim.outcome = DROP_ERROR
    victim.sent_cycle = env.cycle
    env.scoreboard.expect(victim)
    env.inflight[row].append(victim)
    env.sources[row].send_nowait(AxiStreamFrame(tdata=list(victim.words),
                                                tuser=list(victim.tuser)))
    while env.in_words[row] == 0:
        await RisingEdge(dut.link_clk)
    await settle(env, 3)
    await env.write_reg(regs.REG_IN_ENABLE, everyone & ~(1 << row))
    env.model.in_enable = everyone & ~(1 << row)
    await wait_accepted(env, [victim])
    await settle(env, 100)
    status = await env.read_reg(regs.REG_INT_STATUS)
    if not status & LINK_LOSS:
        env.error(f"INT_STATUS {status:#x}, LINK_LOSS not set by the closing filler")
    await env.write_reg(regs.REG_INT_STATUS, status)

    # Expect packets of the disabled input dropped, a bad header under rule 1 too
    env.log.info("disable: sending two packets to the disabled input")
    dropped = [env.new_packet(row, 1 << out, 0, 64),
               env.new_packet(row, 1 << out, 0, 96, crc_ok=False)]
    for packet in dropped:
        send_uncharged(env, packet)
        if packet.outcome != DROP_DISABLED:
            env.error(f"model gives packet {packet.ident} of disabled input {row} "
                      f"outcome {packet.outcome}, expected header rule 1")
    await wait_accepted(env, dropped)
    await settle(env, 200)
    status = await env.read_reg(regs.REG_INT_STATUS)
    if status & (PROTOCOL | LINK_LOSS):
        env.error(f"INT_STATUS {status:#x} after packets dropped under header rule 1")
    if not adapter.settled():
        for line in adapter.shortfall()[:4]:
            env.error(f"adapter {row}: closed packet did not return its count, {line}")

    # Re-enable through a drain and resume
    env.log.info("disable: re-enabling input %d through a row drain", row)
    await env.write_reg(regs.REG_IN_ENABLE, everyone)
    env.model.in_enable = everyone
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
    await wait_status(env, row, 1)
    await rebase(env, row)
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
    await wait_status(env, row, 0)
    for index in range(6):
        env.offer(env.new_packet(row, 1 << (index % ports), 0, MAX_BYTES))
    await env.drain(limit=6000)
    env.finish()


@cocotb.test()
async def test_drain_back_to_one(dut):
    env = FabricEnv(dut, seed=2104, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    row = 3 % ports
    tap = FieldTap(env)
    env.credit_tap = tap

    # Go to four classes and back to one, checking every word's group
    steps = [(MODE_FOUR, [32, 32, 32, 32], 1), (MODE_ONE, [128, 0, 0, 0], 0)]
    for mode, sizes, epoch in steps:
        env.log.info("mode change: row %d to mode %d with regions %s", row, mode, sizes)
        await env.write_reg(regs.REG_ROW_MODE(row), mode)
        await env.write_reg(regs.REG_ROW_REGION(row), pack_regions(sizes))
        await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
        await wait_status(env, row, 1)
        await settle(env, 100)
        if tap.last[row] != (mode, epoch):
            env.error(f"credit port {row}: last word mode and epoch {tap.last[row]}, "
                      f"expected {(mode, epoch)}")
        env.model.mode = mode
        fresh = RebasedAdapter(row, ports, FabricModel(ports, mode=mode), sizes, epoch=epoch)
        env.adapters[row] = fresh
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        await wait_status(env, row, 0)

        # Send a few packets of every class the mode has
        classes = 4 if mode == MODE_FOUR else 1
        for index in range(8):
            env.offer(env.new_packet(row, 1 << (index % ports), index % classes, MAX_BYTES))
        await env.drain(limit=6000)
    env.finish()


@cocotb.test()
async def test_commit_rewritten(dut):
    env = FabricEnv(dut, seed=2105, cycle_limit=20000)
    await env.start()
    row = 2 % env.num_ports
    tap = FieldTap(env)
    env.credit_tap = tap

    # Commit two classes, then spoil the shadow before the drain
    env.log.info("rewrite: committing two classes to row %d and spoiling the shadow", row)
    await env.write_reg(regs.REG_ROW_MODE(row), MODE_TWO)
    await env.write_reg(regs.REG_ROW_REGION(row), pack_regions([64, 64, 0, 0]))
    await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
    if not (await env.read_reg(regs.REG_ROW_PENDING)) & (1 << row):
        env.error(f"row {row} commit of two classes not pending")
    await env.write_reg(regs.REG_ROW_MODE(row), MODE_RESERVED)

    # Expect the drain to apply nothing and report the refusal
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
    await wait_status(env, row, 1)
    error = await env.read_reg(regs.REG_COMMIT_ERROR)
    pending = await env.read_reg(regs.REG_ROW_PENDING)
    if not (error >> row) & 1:
        env.error(f"spoiled commit of row {row} not reported in COMMIT_ERROR ({error:#x})")
    if (pending >> row) & 1:
        env.error(f"spoiled commit of row {row} still pending")
    await settle(env, 100)
    epoch = await read_epoch(env, row)
    if epoch != 1 or tap.last[row] != (MODE_ONE, 1):
        env.error(f"credit port {row}: mode and epoch {tap.last[row]}, ROW_EPOCH bit {epoch}, "
                  f"after a refused apply, expected {(MODE_ONE, 1)}")
    env.log.info("rewrite: refused at the drain, row %d stays in one class, epoch 1", row)

    # Resume and run one-class traffic
    await rebase(env, row)
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
    await wait_status(env, row, 0)
    for index in range(4):
        env.offer(env.new_packet(row, 1 << (index % env.num_ports), 0, MAX_BYTES))
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_hol_timeout_stalled_egress(dut):
    env = FabricEnv(dut, seed=2106, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    out = 1 % ports
    ticks = 2

    # Set the timeout and hold the output
    await env.write_reg(regs.REG_HOL_TIMEOUT, ticks)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    env.sinks[out].pause = True

    # Fill the egress and start a second packet, then queue a third and a
    # fourth behind the stalled one. Neither of the last two is chosen while a
    # packet of the output is in progress, so both expire.
    sources = [0, 2 % ports, 3 % ports, 1 % ports]
    packets = []
    for src in sources:
        packet = env.new_packet(src, 1 << out, 0, MAX_BYTES)
        packets.append(packet)
        env.offer(packet)
        await wait_accepted(env, [packet])
        await settle(env, 200)
    late = packets[2:]
    for packet in late:
        packet.discard[out] = (TIMEOUT, True)
    env.log.info("timeout: output %d held with four packets, waiting for the last two to expire", out)

    # Expect the last two discarded and their counts home while the output is held
    start = env.cycle
    for packet in late:
        adapter = env.adapters[packet.src]
        while env.cycle - start < (ticks + 2) * 1024:
            if adapter.settled():
                break
            await env.cycles(50)
        waited = env.cycle - packet.in_cycle
        if not adapter.settled():
            env.error(f"packet {packet.ident} of input {packet.src} not discarded on timeout "
                      f"within {waited} link cycles")
        elif waited * 2560 < (ticks - 1) * 1024 * 2222:
            env.error(f"packet {packet.ident} discarded after {waited} link cycles, before "
                      f"{ticks - 1} ticks")
        env.log.info("timeout: count of input %d home after %d link cycles", packet.src, waited)

    # Release the output and expect the first two delivered
    env.sinks[out].pause = False
    await env.drain(limit=4000)
    for packet in late:
        if packet.delivered:
            env.error(f"packet {packet.ident} delivered after its timeout discard")
    env.finish()


@cocotb.test()
async def test_two_rows_drain(dut):
    env = FabricEnv(dut, seed=2107, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    rows = [0, 3 % ports]
    everyone = list(range(ports))

    # Run traffic on every row, then stop two of them
    start = env.cycle
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.4,
                               start=start, stop=start + 3000))
    await settle(env, 500)
    held = {}
    for row in rows:
        env.generators[row] = None
        adapter = env.adapters[row]
        held[row] = [packet for queue in adapter.voqs.values() for packet in queue]
        adapter.voqs = {}
        adapter.order.clear()
    while any(env.inflight[row] or not env.sources[row].idle() for row in rows):
        await RisingEdge(dut.link_clk)

    # Drain both while the other rows keep sending
    env.log.info("two rows: draining rows %s while the others run", rows)
    for row in rows:
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
    for row in rows:
        await wait_status(env, row, 1)
    status = await env.read_reg(regs.REG_DRAIN_STATUS)
    want = sum(1 << row for row in rows)
    if status != want:
        env.error(f"DRAIN_STATUS {status:#x}, expected {want:#x}")
    await settle(env, 300)
    for row in rows:
        if not env.adapters[row].settled():
            for line in env.adapters[row].shortfall()[:4]:
                env.error(f"adapter {row} short after the drain: {line}")

    # Resume one row at a time and send the held packets
    for row in rows:
        await rebase(env, row)
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        await wait_status(env, row, 0)
        for packet in held[row]:
            env.adapters[row].enqueue(packet)
        env.log.info("two rows: row %d resumed with %d packets", row, len(held[row]))
    await env.drain(limit=20000)
    env.finish()


async def count_hold_drops(dut, row, drops):
    """Count the link cycles in which the row's tready falls."""
    was = 1
    while True:
        await RisingEdge(dut.link_clk)
        now = (int(dut.s_axis_tready.value) >> row) & 1
        if was and not now:
            drops[0] += 1
        was = now


@cocotb.test()
async def test_drain_under_arrivals(dut):
    env = FabricEnv(dut, seed=2108, cycle_limit=60000)
    await env.start()
    ports = env.num_ports
    row = 1 % ports
    rounds = 16

    # Keep short packets arriving at the row through every drain
    start = env.cycle
    env.attach(row, stream(env, env.rng, row, list(range(ports)), "min", load=0.04,
                           start=start, stop=start + 30000))
    await settle(env, 200)

    # Drain and resume over and over without a commit
    # A hold that falls more than once in a drain was released after a word
    # appeared in the confirm window.
    drops = [0]
    monitor = cocotb.start_soon(count_hold_drops(dut, row, drops))
    aborted = 0
    for index in range(rounds):
        drops[0] = 0
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
        if await wait_status(env, row, 1) is None:
            break
        aborted += max(drops[0] - 1, 0)
        await settle(env, env.rng.randrange(20, 60))
        await rebase(env, row)
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        await settle(env, env.rng.randrange(20, 120))
    monitor.cancel()
    env.log.info("arrivals: %d drains of row %d, %d confirm windows released", rounds, row,
                 aborted)

    # Stop the traffic and expect every packet delivered and every count home
    env.generators[row] = None
    await env.drain(limit=10000)
    env.finish()


@cocotb.test()
async def test_drain_no_commit(dut):
    env = FabricEnv(dut, seed=2109, credit_delay=72, credit_ready=0.5, cycle_limit=60000)
    await env.start()
    ports = env.num_ports
    row = 3 % ports
    everyone = list(range(ports))
    tap = FieldTap(env)
    env.credit_tap = tap

    # Drain the row twice under credit backpressure, with no commit
    for round_index in range(2):
        start = env.cycle
        env.attach(row, stream(env, env.rng, row, everyone, "random", load=0.6,
                               start=start, stop=start + 800))
        await settle(env, 900)
        env.generators[row] = None
        adapter = env.adapters[row]
        held = [packet for queue in adapter.voqs.values() for packet in queue]
        adapter.voqs = {}
        adapter.order.clear()
        while env.inflight[row] or not env.sources[row].idle():
            await RisingEdge(dut.link_clk)
        before = await read_epoch(env, row)
        env.log.info("no commit: drain %d of row %d in epoch %d, %d packets held back",
                     round_index, row, before, len(held))
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
        await wait_status(env, row, 1)

        # Expect the epoch toggled and carried by the credit words
        epoch = await read_epoch(env, row)
        if epoch == before:
            env.error(f"ROW_EPOCH bit {row} stayed {epoch} over a drain without a commit")
        await settle(env, 300)
        if tap.last[row] != (MODE_ONE, epoch):
            env.error(f"credit port {row}: last word mode and epoch {tap.last[row]}, "
                      f"expected {(MODE_ONE, epoch)}")
        if not adapter.settled():
            for line in adapter.shortfall()[:4]:
                env.error(f"adapter {row} short after drain {round_index}: {line}")

        # Restart the adapter in the new epoch, resume and send what was held
        fresh = await rebase(env, row)
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        await wait_status(env, row, 0)
        for packet in held:
            fresh.enqueue(packet)
        env.log.info("no commit: row %d resumed in epoch %d with %d packets", row, epoch,
                     len(held))
    await env.drain(limit=20000)
    env.finish()


class CoreClock:
    """Counts core cycles and notes the setup and access cycles of register accesses."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        self.setup = None
        self.access = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.core_clk)
            self.count += 1
            await FallingEdge(self.dut.core_clk)
            select = int(self.dut.s_apb_psel.value)
            enable = int(self.dut.s_apb_penable.value)
            if select and not enable:
                self.setup = self.count
            if select and enable and int(self.dut.s_apb_pready.value):
                self.access = self.count

    async def until(self, cycle):
        while self.count < cycle:
            await RisingEdge(self.dut.core_clk)


async def find_drain_end(env, clock, row):
    """Bound the core cycle of an idle row's drain end relative to the go.

    A read samples the status in its setup cycle, and the bit is set from the
    cycle after the end. The earliest read that shows the bit, over passes
    shifted by one cycle, bounds the end. The sweep then checks every write
    cycle around that bound, so a bound past the real end fails there.
    """
    low = None
    high = None
    for shift in range(3):
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
        go_cycle = clock.access
        await clock.until(go_cycle + shift + 1)
        while True:
            status = await env.read_reg(regs.REG_DRAIN_STATUS)
            sample = clock.setup - go_cycle
            if (status >> row) & 1:
                high = sample - 1 if high is None else min(high, sample - 1)
                break
            low = sample if low is None else max(low, sample)
            if sample > DRAIN_LIMIT:
                env.error(f"idle row {row} not drained in the calibration")
                return None
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
    env.log.info("race: drain end of idle row %d at most %d core cycles after the go "
                 "(last clear sample at %d)", row, high, low)
    return high


@cocotb.test()
async def test_drain_end_race(dut):
    env = FabricEnv(dut, seed=2110, cycle_limit=60000)
    await env.start()
    row = 2 % env.num_ports
    tap = FieldTap(env)
    env.credit_tap = tap
    clock = CoreClock(dut)
    settings = {MODE_ONE: [128, 0, 0, 0], MODE_FOUR: [32, 32, 32, 32]}
    end = await find_drain_end(env, clock, row)
    if end is None:
        env.finish()
        return
    active = MODE_ONE

    # Sweep a write across the drain end, one core cycle at a time
    # A write acts in its access cycle and meets the end when that cycle is
    # the end cycle or earlier.
    for kind in ("commit", "resume", "clear"):
        for delay in range(end - 6, end + 3):
            target = MODE_FOUR if active == MODE_ONE else MODE_ONE
            await env.write_reg(regs.REG_ROW_MODE(row), target)
            await env.write_reg(regs.REG_ROW_REGION(row), pack_regions(settings[target]))
            if kind == "resume":
                await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
            if kind == "clear":
                await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
                await env.write_reg(regs.REG_ROW_MODE(row), MODE_RESERVED)
            epoch = await read_epoch(env, row)

            # Start the drain and place the write
            await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
            go_cycle = clock.access
            await clock.until(go_cycle + delay)
            if kind == "commit":
                await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
            elif kind == "resume":
                await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
            else:
                await env.write_reg(regs.REG_COMMIT_ERROR, 1 << row)
            act = clock.access - go_cycle
            before_end = act <= end
            await clock.until(go_cycle + end + 8)

            # Read the outcome
            status = (await env.read_reg(regs.REG_DRAIN_STATUS) >> row) & 1
            pending = (await env.read_reg(regs.REG_ROW_PENDING) >> row) & 1
            error = (await env.read_reg(regs.REG_COMMIT_ERROR) >> row) & 1
            new_epoch = await read_epoch(env, row)
            ended = not (kind == "resume" and before_end)
            applied = kind == "commit" and before_end or kind == "resume" and ended
            want = {"status": int(ended and kind != "resume"),
                    "pending": int(kind in ("commit", "resume") and not applied),
                    "error": int(kind == "clear" and before_end),
                    "epoch": epoch ^ int(ended)}
            seen = {"status": status, "pending": pending, "error": error, "epoch": new_epoch}
            env.log.info("race: %s acting %d cycles after the go (end at %d): %s", kind, act,
                         end, seen)
            if seen != want:
                env.error(f"{kind} acting {act} core cycles after the go, drain end at {end}: "
                          f"seen {seen}, expected {want}")
            if applied:
                active = target

            # Leave the row idle, released and with nothing pending
            if pending:
                await env.write_reg(regs.REG_ROW_MODE(row), active)
                await env.write_reg(regs.REG_ROW_REGION(row),
                                    pack_regions(settings[active]))
                await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
                await wait_status(env, row, 1)
            await env.write_reg(regs.REG_COMMIT_ERROR, 1 << row)
            await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
            await settle(env, 60)
            new_epoch = await read_epoch(env, row)
            if tap.last[row] != (active, new_epoch):
                env.error(f"credit port {row}: mode and epoch {tap.last[row]}, expected "
                          f"{(active, new_epoch)}")

    # Send through the row in the mode it ended in
    env.model.mode = active
    await rebase(env, row, active, settings[active])
    classes = 4 if active == MODE_FOUR else 1
    for index in range(8):
        env.offer(env.new_packet(row, 1 << (index % env.num_ports), index % classes, MAX_BYTES))
    await env.drain(limit=6000)
    env.finish()


@cocotb.test()
async def test_column_commit_checks(dut):
    env = FabricEnv(dut, seed=2111, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    row = 0
    column = 3 % ports
    regions = [32, 32, 32, 32]
    quanta_address = regs.REG_COL_QUANTA(column)

    # Put the row in four classes
    env.log.info("quanta: moving row %d to four classes", row)
    await env.write_reg(regs.REG_ROW_MODE(row), MODE_FOUR)
    await env.write_reg(regs.REG_ROW_REGION(row), pack_regions(regions))
    await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
    await wait_status(env, row, 1)
    env.model.mode = MODE_FOUR
    await rebase(env, row, MODE_FOUR, regions)
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
    await wait_status(env, row, 0)

    # Refuse a zero quantum for each of classes 1 to 3
    for cls in (1, 2, 3):
        quanta = 0x28282828 & ~regs.COL_QUANTUM_MASK(cls)
        await env.write_reg(quanta_address, quanta)
        env.log.info("quanta: committing column %d with %#010x", column, quanta)
        await env.apb.write(regs.REG_COL_COMMIT, commit_command(column), error_expected=True)

    # A zero class 0 quantum is unused and taken
    await env.write_reg(quanta_address, 0x28282800)
    await env.apb.write(regs.REG_COL_COMMIT, commit_command(column))

    # Expect every class to reach the column
    env.log.info("quanta: sending every class from row %d to column %d", row, column)
    for index in range(16):
        env.offer(env.new_packet(row, 1 << column, index % 4, MAX_BYTES))
    await env.drain(limit=8000)
    env.finish()
