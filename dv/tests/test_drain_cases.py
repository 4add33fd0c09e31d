"""Directed row drain, commit and recovery cases."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from drain import (RowDrain, SettingWatch, command, commit_command, drain_row, pack_regions,
                   read_bit, wait_until)
from fabric_env import CORE_PERIOD_PS, FabricEnv
from mcq_defs import COUNT_MOD, MAX_BYTES, MODE_FOUR, MODE_ONE, MODE_TWO, XP_DEPTH
from mcq_regs import regs
from model import CRC_LSB, CREDIT_REFUSED
from test_resets import FirstWords, flush_links, restart_links, wait_tready_low
from test_review import send_charged
from traffic import random_length, stream

ALL_CAUSES = regs.INT_MASK
PROTOCOL = regs.INT_PROTOCOL
CREDIT_VIOL = regs.INT_CREDIT_VIOL
DRAIN_DONE = regs.INT_DRAIN_DONE
RESET_REGIONS = [XP_DEPTH]


def start_traffic(env, length, rows=None, load=0.8, classes=1):
    everyone = list(range(env.num_ports))
    start = env.cycle
    for src in everyone if rows is None else rows:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=load,
                               classes=classes, start=start, stop=start + length))


def burst(env, row, count=None):
    for col in range(env.num_ports):
        for _ in range(count or 2):
            env.offer(env.new_packet(row, 1 << col, 0, random_length(env.rng, "random")))


async def row_pending(env, row):
    return await read_bit(env, regs.REG_ROW_PENDING, row)


async def commit(env, row, mode, regions):
    await env.write_reg(regs.REG_ROW_MODE(row), mode)
    await env.write_reg(regs.REG_ROW_REGION(row), pack_regions(regions))
    await env.write_reg(regs.REG_ROW_COMMIT, commit_command(row))


async def hold_credit(env, row, cycles):
    env.credit_sinks[row].pause = True
    await env.cycles(cycles)
    env.credit_sinks[row].pause = False


def ingress_ready(env, row):
    return (int(env.dut.s_axis_tready.value) >> row) & 1


async def new_env(dut, seed, **kwargs):
    kwargs.setdefault("credit_delay", 8)
    kwargs.setdefault("cycle_limit", 60000)
    env = FabricEnv(dut, seed=seed, **kwargs)
    await env.start()
    watch = SettingWatch(env)
    env.credit_tap = watch
    return env, watch


@cocotb.test()
async def test_drain_idle(dut):
    env, watch = await new_env(dut, 1801)
    ports = env.num_ports
    row = 1 % ports

    # Run every row, then let it go idle
    start_traffic(env, 400)
    await env.drain(limit=6000)

    # Drain the idle row without a commit and hold it
    drain = RowDrain(env, row, commit=False)
    await drain.stop()
    await drain.start()
    await drain.wait()
    status = await env.read_reg(regs.REG_DRAIN_STATUS)
    env.log.info("idle drain: DRAIN_STATUS %#x after %d link cycles", status, drain.cycles)
    if status != 1 << row:
        env.error(f"idle drain: DRAIN_STATUS {status:#x}, expected only row {row}")

    # Restart the adapter in the toggled epoch
    drain.reset_adapter()
    await drain.wait_base()
    drain.check_counts()

    # Offer a packet while held and expect it to wait for resume
    held = env.new_packet(row, 1 << ((row + 1) % ports), 0, MAX_BYTES)
    env.offer(held)
    env.adapters[row].stopped = False
    env.adapters[row].blocked = False
    for _ in range(100):
        await RisingEdge(dut.link_clk)
        if ingress_ready(env, row):
            env.error(f"idle drain: input {row} ready while the row is held")
            break
        others = int(dut.s_axis_tready.value) | (1 << row)
        if others != (1 << ports) - 1:
            env.error(f"idle drain: other inputs not ready ({others:#x}) while row {row} is held")
            break
    if held.in_cycle is not None:
        env.error(f"idle drain: packet {held.ident} entered held row {row}")
    await drain.resume()
    await wait_until(env, lambda: held.in_cycle is not None, 200, "the held packet after resume")

    # Drain again with a commit of the same mode and expect the epoch to toggle back
    await env.drain(limit=4000)
    await drain_row(env, row, MODE_ONE, RESET_REGIONS)
    burst(env, row)
    await env.drain(limit=6000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1), (MODE_ONE, 0)], "idle drain")
    for port in range(ports):
        if port != row:
            watch.expect(port, [(MODE_ONE, 0)], "idle drain")
    env.finish()


@cocotb.test()
async def test_drain_go_twice(dut):
    env, watch = await new_env(dut, 1802)
    ports = env.num_ports
    row = 2 % ports
    start_traffic(env, 3000)
    await env.cycles(300)

    # Write go twice while the row's last packets are in flight
    drain = RowDrain(env, row, MODE_ONE, RESET_REGIONS)
    await drain.stop(wait_link=False)
    await drain.write_commit()
    await drain.start()
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
    await drain.wait()
    drain.reset_adapter()
    await drain.wait_base()
    drain.check_counts()

    # Write go a third time while held and expect the drain to run again
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row))
    await env.cycles(200)
    if not await read_bit(env, regs.REG_DRAIN_STATUS, row):
        env.error(f"go twice: DRAIN_STATUS bit {row} not set again after a go while held")
    if ingress_ready(env, row):
        env.error(f"go twice: input {row} ready after a go while held")
    if await drain.read_epoch() != drain.before:
        env.error(f"go twice: ROW_EPOCH bit {row} is {drain.epoch} after the second drain end, "
                  f"expected {drain.before}")

    # Restart the adapter in that epoch, resume and run on
    drain.reset_adapter()
    await drain.wait_base()
    drain.check_counts()
    await drain.resume()
    await env.drain(limit=10000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1), (MODE_ONE, 0)], "go twice")
    env.finish()


@cocotb.test()
async def test_resume_without_drain(dut):
    env, watch = await new_env(dut, 1803)
    row = 3 % env.num_ports
    start_traffic(env, 1500)
    await env.cycles(300)

    # Write resume to a row that is not drained, twice
    for _ in range(2):
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        status = await env.read_reg(regs.REG_DRAIN_STATUS)
        pending = await env.read_reg(regs.REG_ROW_PENDING)
        env.log.info("resume without drain: DRAIN_STATUS %#x, ROW_PENDING %#x", status, pending)
        if status or pending:
            env.error(f"resume without drain: DRAIN_STATUS {status:#x}, ROW_PENDING {pending:#x}")
        await env.cycles(100)

    # Resume twice after a real drain
    await drain_row(env, row, resume=True)
    await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
    burst(env, row)
    await env.drain(limit=10000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1)], "resume without drain")
    env.finish()


@cocotb.test()
async def test_commit_pending_busy(dut):
    env, watch = await new_env(dut, 1804)
    ports = env.num_ports
    row = 1 % ports
    start_traffic(env, 2500)
    await env.cycles(300)

    # Commit two classes to a busy row, twice, and expect it to wait
    for _ in range(2):
        await commit(env, row, MODE_TWO, [64, 64])
    for _ in range(10):
        pending = await env.read_reg(regs.REG_ROW_PENDING)
        errors = await env.read_reg(regs.REG_COMMIT_ERROR)
        if pending != 1 << row or errors:
            env.error(f"busy commit: ROW_PENDING {pending:#x} and COMMIT_ERROR {errors:#x}, "
                      f"expected only row {row} pending")
            break
        await env.cycles(50)
    if watch.history[row] != [(MODE_ONE, 0)]:
        env.error(f"busy commit: row {row} words changed to {watch.history[row]} before a drain")
    env.log.info("busy commit: row %d pending for 500 link cycles under traffic", row)

    # Drain and expect the merged commit applied once
    env.generators[row] = None
    await drain_row(env, row, MODE_TWO, [64, 64])
    if await row_pending(env, row):
        env.error(f"busy commit: ROW_PENDING bit {row} still set after the drain")
    start_traffic(env, 600, rows=[row], classes=2)
    await env.drain(limit=10000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_TWO, 1)], "busy commit")
    env.finish()


async def refused_commits(dut, seed, cases, label):
    env, watch = await new_env(dut, seed)
    row = 2 % env.num_ports

    # Expect each bad commit refused with nothing pending
    for name, mode, regions in cases:
        await commit(env, row, mode, regions)
        errors = await env.read_reg(regs.REG_COMMIT_ERROR)
        pending = await env.read_reg(regs.REG_ROW_PENDING)
        env.log.info("%s: %s gives COMMIT_ERROR %#x, ROW_PENDING %#x", label, name, errors, pending)
        if errors != 1 << row or pending:
            env.error(f"{label}: {name} gives COMMIT_ERROR {errors:#x} and ROW_PENDING "
                      f"{pending:#x}, expected bit {row} and nothing pending")
        await env.write_reg(regs.REG_COMMIT_ERROR, 1 << row)
        if await env.read_reg(regs.REG_COMMIT_ERROR):
            env.error(f"{label}: COMMIT_ERROR not cleared by writing 1")

    # Drain without a commit and expect the mode unchanged and the epoch toggled
    await drain_row(env, row, commit=False)
    burst(env, row)
    await env.drain(limit=6000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1)], label)
    env.finish()


@cocotb.test()
async def test_commit_errors(dut):
    await refused_commits(dut, 1805, [
        ("mode 3", 3, [XP_DEPTH]),
        ("four regions of 40 words", MODE_FOUR, [40, 40, 40, 40]),
        ("two regions of 100 and 29 words", MODE_TWO, [100, 29]),
    ], "commit errors")


@cocotb.test()
async def test_commit_error_regions(dut):
    await refused_commits(dut, 1806, [
        ("a class in use with 9 words", MODE_TWO, [9, 64]),
        ("an unused class with 8 words", MODE_ONE, [64, 8]),
    ], "region commit errors")


@cocotb.test()
async def test_recover_protocol(dut):
    env, watch = await new_env(dut, 1807)
    ports = env.num_ports
    row = 1 % ports
    out = 3 % ports
    start_traffic(env, 2000)
    await env.cycles(200)
    await env.write_reg(regs.REG_INT_STATUS, ALL_CAUSES)

    # Send a charged packet whose header CRC fails
    adapter = env.adapters[row]
    env.generators[row] = None
    await wait_until(env, lambda: env.sources[row].idle() and not env.inflight[row], 500,
                     f"input {row} idle")
    bad = env.new_packet(row, 1 << out, 0, MAX_BYTES)
    bad.words[0] ^= 1 << CRC_LSB
    send_charged(env, bad)
    await wait_until(env, lambda: bad.in_cycle is not None, 200, "the bad packet's tlast")
    await env.cycles(100)
    status = await env.read_reg(regs.REG_INT_STATUS)
    env.log.info("protocol recovery: bad packet sent, INT_STATUS %#04x, adapter %d column %d "
                 "has %d packets outstanding", status, row, out, len(adapter.sizes[out][0]))
    if not status & PROTOCOL:
        env.error(f"protocol recovery: PROTOCOL cause not set ({status:#04x})")

    # Drain, reset the adapter and expect the base one packet short
    await drain_row(env, row, MODE_ONE, RESET_REGIONS, lost={(out, 0): 1})
    start_traffic(env, 1000, rows=[row])
    await env.drain(limit=10000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1)], "protocol recovery")
    env.finish()


@cocotb.test()
async def test_recover_credit_violation(dut):
    env, watch = await new_env(dut, 1808)
    ports = env.num_ports
    row = 2 % ports
    out = 1 % ports
    adapter = env.adapters[row]
    await env.write_reg(regs.REG_INT_STATUS, ALL_CAUSES)
    before = await env.read_reg(regs.REG_CREDIT_VIOL)

    # Hold the output and let the adapter overrun its crosspoint
    env.sinks[out].pause = True
    adapter.free[out][0] += 2 * XP_DEPTH
    packets = [env.new_packet(row, 1 << out, 0, MAX_BYTES) for _ in range(26)]
    fits = XP_DEPTH // packets[0].declared_words
    for packet in packets:
        env.offer(packet)
    await wait_until(env, lambda: all(packet.in_cycle is not None for packet in packets), 1000,
                     "every packet into the input")
    for index, packet in enumerate(packets):
        if index >= fits - 2:
            packet.outcome = CREDIT_REFUSED
    await env.cycles(100)

    # Release the output and count the packets it sends
    env.sinks[out].pause = False
    await env.cycles(800)
    delivered = [index for index, packet in enumerate(packets) if out in packet.delivered]
    refused = len(packets) - len(delivered)
    env.log.info("credit violation: %d packets sent, %d delivered, %d refused", len(packets),
                 len(delivered), refused)
    if delivered != list(range(len(delivered))) or len(delivered) < fits:
        env.error(f"credit violation: packets {delivered} delivered, expected the first "
                  f"{fits} or more in order")
    status = await env.read_reg(regs.REG_INT_STATUS)
    counted = (await env.read_reg(regs.REG_CREDIT_VIOL) - before) % (1 << 32)
    env.log.info("credit violation: INT_STATUS %#04x, CREDIT_VIOL counted %d", status, counted)
    if not status & CREDIT_VIOL:
        env.error(f"credit violation: CREDIT_VIOL cause not set ({status:#04x})")
    if counted != refused:
        env.error(f"credit violation: CREDIT_VIOL counted {counted}, {refused} packets refused")
    if adapter.saved[out][0] != len(delivered) % COUNT_MOD:
        env.error(f"credit violation: count {adapter.saved[out][0]}, expected {len(delivered)}")

    # Recover the row and run clean traffic
    await drain_row(env, row, MODE_ONE, RESET_REGIONS, lost={(out, 0): refused})
    start_traffic(env, 1500)
    await env.drain(limit=10000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1)], "credit violation")
    env.finish()


@cocotb.test()
async def test_epoch_back_to_back(dut):
    env, watch = await new_env(dut, 1809, credit_delay=72)
    ports = env.num_ports
    row = 0
    others = [port for port in range(ports) if port != row]
    start_traffic(env, 6000, rows=others, load=0.7)

    # Drain with a commit, again at once, once without a commit, then once more
    # Each drain runs with the row's sideband held off, so words of the old epoch
    # wait in the credit FIFO when the epoch toggles.
    plan = [(MODE_TWO, [64, 64], True), (MODE_ONE, RESET_REGIONS, True),
            (MODE_ONE, RESET_REGIONS, False), (MODE_ONE, RESET_REGIONS, True)]
    for mode, regions, with_commit in plan:
        burst(env, row, 1)
        await wait_until(env, lambda: env.inflight[row], 200, f"traffic on row {row}")
        hold = cocotb.start_soon(hold_credit(env, row, 300))
        drain = await drain_row(env, row, mode, regions, commit=with_commit)
        await hold
        env.log.info("epoch: row %d drained in %d link cycles, commit %d, now mode %d epoch %d",
                     row, drain.cycles, with_commit, env.adapters[row].mode,
                     env.adapters[row].epoch)
    burst(env, row)
    await env.drain(limit=20000)
    watch.expect(row, [(MODE_ONE, 0), (MODE_TWO, 1), (MODE_ONE, 0), (MODE_ONE, 1),
                       (MODE_ONE, 0)], "epoch")
    for port in others:
        watch.expect(port, [(MODE_ONE, 0)], "epoch")
    env.finish()


async def release(env, reset, address, label):
    """Release a reset on a core edge with a register read set up in the next cycle."""
    read = cocotb.start_soon(env.read_reg(address))
    await RisingEdge(env.dut.core_clk)
    reset.value = 1
    await RisingEdge(env.dut.core_clk)
    if not (int(env.dut.s_apb_psel.value) and not int(env.dut.s_apb_penable.value)):
        env.error(f"{label}: no APB setup phase in the first core cycle after the release")
    return read


@cocotb.test()
async def test_drain_link_reset(dut):
    env, watch = await new_env(dut, 1810, egress_ready=0.9)
    ports = env.num_ports
    row = 1 % ports
    start_traffic(env, 2500)
    await env.cycles(500)

    # Start a drain with the row's last packet still on the link
    drain = RowDrain(env, row, MODE_ONE, RESET_REGIONS)
    await drain.stop(wait_link=False)
    await drain.write_commit()
    await drain.start()
    env.log.info("drain link reset: drain of row %d started, %d packets in flight", row,
                 len(env.inflight[row]))

    # Assert the link reset between clock edges and follow the ports until it takes effect
    await env.drop_reset_pin("link_rst_n")
    await wait_tready_low(env)
    cut_inputs, cut_outputs = restart_links(env)
    env.log.info("drain link reset: inputs %s and outputs %s were inside a packet",
                 cut_inputs, sorted(cut_outputs))
    await env.cycles(env.rng.randrange(8, 40))

    # Release it with a register read in the first core cycle
    env.eg_in_packet = [False] * ports
    env.in_reset = False
    read = await release(env, dut.link_rst_n, regs.REG_DRAIN_STATUS, "drain link reset")
    first = FirstWords(env, "drain link reset")
    watcher = cocotb.start_soon(first.watch(limit=300))
    await read
    env.log.info("drain link reset: DRAIN_STATUS %#x in the first core cycle", read.result())

    # Expect the drain to finish and the row to come back in step
    await drain.wait()
    drain.reset_adapter()
    await drain.wait_base()
    drain.check_counts()
    await drain.resume()
    await watcher
    start_traffic(env, 800, rows=[row])
    await env.drain(limit=20000)
    first.check()
    watch.expect(row, [(MODE_ONE, 0), (MODE_ONE, 1)], "drain link reset")
    env.finish()


@cocotb.test()
async def test_drain_core_reset(dut):
    env, watch = await new_env(dut, 1811, egress_ready=0.9)
    ports = env.num_ports
    row = 2 % ports
    start_traffic(env, 2500)
    await env.cycles(500)

    # Start a drain with a pending change of mode
    drain = RowDrain(env, row, MODE_TWO, [64, 64])
    await drain.stop(wait_link=False)
    await drain.write_commit()
    await drain.start()

    # Assert the core reset between clock edges and flush the links
    await Timer(env.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
    env.log.info("drain core reset: asserted at link cycle %d", env.cycle)
    await env.assert_resets(dut.core_rst_n)
    env.feeding = False
    await wait_tready_low(env)
    flush_links(env)
    for port, adapter in enumerate(env.adapters):
        adapter.core_reset(MODE_ONE, RESET_REGIONS)
        adapter.stopped = False
        env.model.set_row_mode(port, MODE_ONE)
    await env.cycles(env.rng.randrange(8, 40))
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()
    watch.seen = [None] * ports
    watch.history = [[] for _ in range(ports)]
    env.credit_open = True
    env.feeding = True
    env.eg_in_packet = [False] * ports
    env.in_reset = False

    # Release it with register reads in the first core cycles
    read = await release(env, dut.core_rst_n, regs.REG_DRAIN_STATUS, "drain core reset")
    await read
    values = {"DRAIN_STATUS": read.result()}
    for name in ("ROW_PENDING", "COMMIT_ERROR", "ROW_EPOCH"):
        values[name] = await env.read_reg(regs[f"REG_{name}"])
    values["ROW_MODE"] = await env.read_reg(regs.REG_ROW_MODE(row))
    values["ROW_REGION"] = await env.read_reg(regs.REG_ROW_REGION(row))
    env.log.info("drain core reset: after the release %s",
                 ", ".join(f"{name} {value:#x}" for name, value in values.items()))
    want = {"DRAIN_STATUS": 0, "ROW_PENDING": 0, "COMMIT_ERROR": 0, "ROW_EPOCH": 0,
            "ROW_MODE": MODE_ONE,
            "ROW_REGION": pack_regions(RESET_REGIONS)}
    for name, value in want.items():
        if values[name] != value:
            env.error(f"drain core reset: {name} reads {values[name]:#x}, expected {value:#x}")

    # Expect every input open again without a resume, and clean traffic in one class
    await env.wait_ready()
    await env.drain(limit=20000)
    for port in range(ports):
        watch.expect(port, [(MODE_ONE, 0)], "drain core reset")
    board = env.scoreboard
    env.log.info("drain core reset: %d packets lost, %d cut by a filler word, %d delivered late",
                 board.lost_to_reset, board.cut_by_reset, board.late)
    env.finish()


def column_fields(value):
    """Cut-through flag and threshold of a COL_MODE value."""
    cut = (value & regs.COL_MODE_CT_MASK) >> regs.COL_MODE_CT_SHIFT
    return cut, (value & regs.COL_MODE_THR_MASK) >> regs.COL_MODE_THR_SHIFT


@cocotb.test()
async def test_column_commit(dut):
    env, watch = await new_env(dut, 1812)
    ports = env.num_ports
    src = 0
    out = 2 % ports
    env.trace_egress.add(out)

    # Measure a lone packet in store-and-forward, then in cut-through
    latency = {}
    for name, value in (("store-and-forward", 0x10), ("cut-through", 0x11)):
        await env.write_reg(regs.REG_COL_MODE(out), value)
        await env.write_reg(regs.REG_COL_COMMIT, commit_command(out))
        pending = await env.read_reg(regs.REG_COL_PENDING)
        readback = await env.read_reg(regs.REG_COL_MODE(out))
        if pending or readback != value:
            env.error(f"column commit: COL_PENDING {pending:#x}, COL_MODE reads {readback:#x} "
                      f"after writing {value:#x}")
        env.model.set_column(out, *column_fields(value))
        packet = env.new_packet(src, 1 << out, 0, MAX_BYTES)
        env.offer(packet)
        await env.drain(limit=2000)
        first_out = min(cycle for cycle in env.egress_cycles[out] if cycle >= packet.sent_cycle)
        latency[name] = first_out - packet.sent_cycle
        env.egress_cycles[out] = []
    env.log.info("column commit: first word out after %s link cycles", latency)
    if latency["cut-through"] > latency["store-and-forward"] - 5:
        env.error(f"column commit: cut-through latency {latency['cut-through']} is not below "
                  f"store-and-forward {latency['store-and-forward']}")

    # Flip the mode and quanta under traffic and expect every packet whole
    start_traffic(env, 2000, load=0.9)
    for step in range(12):
        value = 0x10 | (step & 1) | ((step % 4) << regs.COL_MODE_THR_SHIFT)
        await env.write_reg(regs.REG_COL_MODE(out), value)
        await env.write_reg(regs.REG_COL_QUANTA(out), 0x0101_0101 * (8 + step))
        await env.write_reg(regs.REG_COL_COMMIT, commit_command(out))
        env.model.set_column(out, *column_fields(value))
        await env.cycles(150)
    await env.drain(limit=10000)
    env.finish()


@cocotb.test()
async def test_global_commit(dut):
    env, watch = await new_env(dut, 1813)

    # Write the timeout with reserved bits set and commit it
    await env.write_reg(regs.REG_HOL_TIMEOUT, 0xA5A5_0040)
    readback = await env.read_reg(regs.REG_HOL_TIMEOUT)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    pending = await env.read_reg(regs.REG_GLOBAL_PENDING)
    after = await env.read_reg(regs.REG_HOL_TIMEOUT)
    command_reads = await env.read_reg(regs.REG_GLOBAL_COMMIT)
    env.log.info("global commit: HOL_TIMEOUT reads %#x before and %#x after the commit, "
                 "GLOBAL_PENDING %#x, GLOBAL_COMMIT reads %#x", readback, after, pending,
                 command_reads)
    if readback != 0x0040 or after != 0x0040:
        env.error(f"global commit: HOL_TIMEOUT reads {readback:#x} and {after:#x}, expected 0x40")
    if pending or command_reads:
        env.error(f"global commit: GLOBAL_PENDING {pending:#x}, GLOBAL_COMMIT {command_reads:#x}")

    # Turn it off again and run traffic
    await env.write_reg(regs.REG_HOL_TIMEOUT, 0)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    start_traffic(env, 800)
    await env.drain(limit=6000)
    env.finish()


async def no_commit_drains(dut, seed, delay):
    env, watch = await new_env(dut, seed, credit_delay=delay)
    ports = env.num_ports
    row = 3 % ports
    others = [port for port in range(ports) if port != row]
    adapter = env.adapters[row]
    refused = await env.read_reg(regs.REG_CREDIT_VIOL)
    start_traffic(env, 8000, rows=others, load=0.5)
    epochs = [(MODE_ONE, 0)]

    # Drain twice without a commit, the sideband held off from the last packets on
    # The first restart waits for every base before the resume. The second resumes
    # at once, so the adapter holds each packet until its crosspoints have a base.
    for round_index, base_first in enumerate((True, False)):
        start_traffic(env, 400, rows=[row], load=0.9)
        await env.cycles(300)
        drain = RowDrain(env, row, commit=False)
        await drain.check_epoch()
        env.credit_sinks[row].pause = True
        await env.cycles(100)
        env.generators[row] = None
        await drain.stop()
        await drain.start()
        await drain.wait()
        drain.reset_adapter()
        epochs.append((MODE_ONE, drain.epoch))
        env.log.info("no commit: drain %d of row %d ended in epoch %d with the sideband held, "
                     "credit delay %d", round_index, row, drain.epoch, delay)

        # Restart the adapter and release the sideband
        burst(env, row)
        if base_first:
            env.credit_sinks[row].pause = False
            await drain.wait_base()
            drain.check_counts()
            await drain.resume()
        else:
            await drain.resume()
            await env.cycles(60)
            sent = [packet for packet in env.scoreboard.packets.values()
                    if packet.src == row and packet.sent_cycle is not None
                    and packet.sent_cycle >= drain.started]
            if sent:
                env.error(f"no commit: adapter {row} sent {len(sent)} packets before any base")
            env.credit_sinks[row].pause = False
            await drain.wait_base()
        env.log.info("no commit: row %d based and resumed, %d packets queued", row,
                     adapter.pending())
        await env.cycles(300)

    # Expect no leak and no refusal
    await env.drain(limit=20000)
    counted = (await env.read_reg(regs.REG_CREDIT_VIOL) - refused) % (1 << 32)
    if counted:
        env.error(f"no commit: {counted} packets refused for lack of room after the drains")
    watch.expect(row, epochs, "no commit")
    env.finish()


@cocotb.test()
async def test_no_commit_long_delay(dut):
    await no_commit_drains(dut, 1814, 72)


@cocotb.test()
async def test_no_commit_short_delay(dut):
    await no_commit_drains(dut, 1815, 0)


async def wait_core(env, cycles):
    for _ in range(cycles):
        await RisingEdge(env.dut.core_clk)


@cocotb.test()
async def test_resume_meets_drain_end(dut):
    env, watch = await new_env(dut, 1816, credit_delay=72)
    ports = env.num_ports
    row = 1 % ports
    adapter = env.adapters[row]
    epochs = [(MODE_ONE, 0)]
    outcomes = {"cancelled": 0, "ended": 0}

    # Write resume at a spread of delays after the go
    # Software tells the two outcomes apart by ROW_EPOCH alone, so a resume that
    # cancels the drain but toggles the epoch, or the reverse, puts the adapter out
    # of step and shows as a leak or a refusal.
    for attempt in range(12):
        burst(env, row, 1)
        await env.cycles(60)
        drain = RowDrain(env, row, commit=False)
        await drain.check_epoch()
        await drain.stop()
        await env.write_reg(regs.REG_INT_STATUS, DRAIN_DONE)
        await drain.start()
        await wait_core(env, env.rng.randrange(0, 120))
        await env.write_reg(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        status = await read_bit(env, regs.REG_DRAIN_STATUS, row)
        epoch = await drain.read_epoch()
        done = await env.read_reg(regs.REG_INT_STATUS) & DRAIN_DONE
        await env.write_reg(regs.REG_INT_STATUS, DRAIN_DONE)
        if status:
            env.error(f"resume race: DRAIN_STATUS bit {row} set after the resume")
        if bool(done) != (epoch != drain.before):
            env.error(f"resume race: DRAIN_DONE cause {int(bool(done))} with ROW_EPOCH moved "
                      f"from {drain.before} to {epoch}")
        if epoch == drain.before:
            outcomes["cancelled"] += 1
        else:
            outcomes["ended"] += 1
            epochs.append((MODE_ONE, epoch))
            drain.reset_adapter()
            await drain.wait_base()
            drain.check_counts()
        adapter.stopped = False
        adapter.blocked = False
        env.log.info("resume race: attempt %d, epoch %d, %s", attempt, epoch,
                     "cancelled" if epoch == drain.before else "ended")
    env.log.info("resume race: %d drains cancelled, %d ended before the resume",
                 outcomes["cancelled"], outcomes["ended"])

    # Expect no leak and both outcomes seen
    burst(env, row)
    await env.drain(limit=20000)
    if not all(outcomes.values()):
        env.error(f"resume race: outcomes {outcomes}, expected both")
    watch.expect(row, epochs, "resume race")
    env.finish()
