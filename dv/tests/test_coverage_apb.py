"""Register accesses refused for their address, and command writes with partial strobes."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from drain import RowDrain, wait_register
from fabric_env import FabricEnv
from mcq_defs import MAX_BYTES, MIN_BYTES
from mcq_regs import bit_index, regs
from traffic import wait_accepted


@cocotb.test()
async def test_unaligned_access(dut):
    env = FabricEnv(dut, seed=2401, cycle_limit=20000)
    await env.start()
    ports = env.num_ports
    targets = [
        ("HOL_TIMEOUT", regs.REG_HOL_TIMEOUT),
        ("ROW_MODE of the last row", regs.REG_ROW_MODE(ports - 1)),
        ("COL_QUANTA of column 0", regs.REG_COL_QUANTA(0)),
    ]

    # Expect PSLVERR, a zero read and no change for every byte offset
    for name, address in targets:
        before = await env.read_reg(address)
        for offset in (1, 2, 3):
            data = await env.apb.read(address + offset, error_expected=True)
            value = int.from_bytes(data, "little")
            if value:
                env.error(f"read of {name} at offset {offset} returned {value:#x}, expected 0")
            await env.apb.write(address + offset, ~before & 0xFFFFFFFF, error_expected=True)
        after = await env.read_reg(address)
        if after != before:
            env.error(f"{name} changed from {before:#x} to {after:#x} by refused writes")
        env.log.info("APB: %s refused at offsets 1 to 3, value %#x kept", name, before)

    # Expect clean traffic after the refused accesses
    for src in range(ports):
        env.offer(env.new_packet(src, 1 << ((src + 1) % ports), 0, MAX_BYTES))
    await env.drain(limit=4000)
    env.finish()


GO = regs.COMMIT_GO
RESUME = regs.DRAIN_RESUME
ALL_BYTES = 0b1111
GO_BYTE = 0b1000
NO_GO_BYTE = 0b0111
RESET_QUANTA = 0x2828_2828

# Link cycles for a go to an idle row to show in DRAIN_STATUS, above 40 core cycles
IDLE_DRAIN_LINK = 40

COMMANDS = (("ROW_COMMIT", regs.REG_ROW_COMMIT), ("COL_COMMIT", regs.REG_COL_COMMIT),
            ("DRAIN_CTRL", regs.REG_DRAIN_CTRL))


async def strobed_write(env, address, value, strobes, limit=16):
    """Drive one APB write with the given byte strobes and return its pslverr."""
    dut = env.dut
    bus = env.apb.bus
    await env.apb.wait()
    await RisingEdge(dut.core_clk)
    bus.paddr.value = address
    bus.pwdata.value = value
    bus.pstrb.value = strobes
    bus.pwrite.value = 1
    bus.penable.value = 0
    bus.psel.value = 1
    await RisingEdge(dut.core_clk)
    bus.penable.value = 1
    for _ in range(limit):
        await FallingEdge(dut.core_clk)
        if int(bus.pready.value):
            break
    else:
        env.error(f"write to {address:#06x} not ready within {limit} core cycles")
    error = int(bus.pslverr.value)
    await RisingEdge(dut.core_clk)
    bus.psel.value = 0
    bus.penable.value = 0
    bus.pwrite.value = 0
    bus.pstrb.value = 0
    return error


async def expect_write(env, name, address, value, strobes, refused, effect):
    error = await strobed_write(env, address, value, strobes)
    env.log.info("strobes: %s %#010x with strobes %s, pslverr %d (expected %d), %s", name, value,
                 f"{strobes:04b}", error, refused, effect)
    if error != refused:
        env.error(f"{name} write {value:#010x} with strobes {strobes:04b}: pslverr {error}, "
                  f"expected {refused} ({effect})")


async def read_state(env):
    names = ("ROW_PENDING", "DRAIN_STATUS", "COMMIT_ERROR", "INT_STATUS")
    return {name: await env.read_reg(regs[f"REG_{name}"]) for name in names}


@cocotb.test()
async def test_command_strobes(dut):
    env = FabricEnv(dut, seed=2402, credit_delay=8, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    drained = regs.INT_DRAIN_DONE
    # An index of NUM_PORTS fits the 5-bit field only below 32 ports
    outside = [ports, 31] if ports < 32 else []
    inside = 1 % ports
    quanta_zero = regs.REG_COL_QUANTA(0)

    # Leave a zero class 1 quantum in the shadow of column 0, so a commit of it is refused
    await env.write_reg(quanta_zero, RESET_QUANTA & ~0xFF00)

    # Expect a write without its go byte to be no command, whatever the index
    for name, address in COMMANDS:
        for index in outside + [inside, 0]:
            await expect_write(env, name, address, GO | index, NO_GO_BYTE, 0,
                               f"go byte not written, index {index}")
    await env.cycles(IDLE_DRAIN_LINK * 2)
    state = await read_state(env)
    env.log.info("strobes: after the writes without a go byte %s",
                 ", ".join(f"{name} {value:#x}" for name, value in state.items()))
    for name in ("ROW_PENDING", "DRAIN_STATUS", "COMMIT_ERROR"):
        if state[name]:
            env.error(f"{name} reads {state[name]:#x} after commands whose go byte was not written")
    if state["INT_STATUS"] & drained:
        env.error("DRAIN_DONE set by a drain command whose go byte was not written")
    if int(dut.s_axis_tready.value) != (1 << ports) - 1:
        env.error(f"ingress tready {int(dut.s_axis_tready.value):#x} after drain commands whose "
                  f"go byte was not written")

    # Expect a column commit with its index byte unwritten to name column 0
    await expect_write(env, "COL_COMMIT", regs.REG_COL_COMMIT, GO | inside, GO_BYTE, 1,
                       f"index byte not written, column 0 refused for its quantum, not column "
                       f"{inside}")
    await env.write_reg(quanta_zero, RESET_QUANTA)
    for index in outside:
        await expect_write(env, "COL_COMMIT", regs.REG_COL_COMMIT, GO | index, GO_BYTE, 0,
                           f"index byte not written, column 0 taken")

    # Hold three packets of row 0 at a stopped output, more than its egress FIFO takes,
    # so the last one stays in the crosspoint and a drain of row 0 cannot end
    held_output = inside
    env.sinks[held_output].pause = True
    held = [env.new_packet(0, 1 << held_output, 0, MAX_BYTES) for _ in range(3)]
    for packet in held:
        env.offer(packet)
    await wait_accepted(env, held)

    # Expect a row commit with its index byte unwritten to name row 0
    drain = RowDrain(env, 0, commit=False)
    await drain.check_epoch()
    await drain.stop()
    for index in [inside] + outside:
        await expect_write(env, "ROW_COMMIT", regs.REG_ROW_COMMIT, GO | index, GO_BYTE, 0,
                           "index byte not written, row 0 pending")
    pending = await env.read_reg(regs.REG_ROW_PENDING)
    env.log.info("strobes: ROW_PENDING %#x after the row commits", pending)
    if pending != 1:
        env.error(f"ROW_PENDING reads {pending:#x} after row commits with the index byte "
                  f"unwritten, expected row 0 only")

    # Expect a drain with its index and discard bytes unwritten to drain row 0 without discard
    drain.before = await drain.read_epoch()
    index = outside[0] if outside else inside
    discard = regs.DRAIN_DISCARD
    await expect_write(env, "DRAIN_CTRL", regs.REG_DRAIN_CTRL, GO | discard | index, GO_BYTE, 0,
                       "index and discard bytes not written, row 0 drained without discard")
    env.stats.causes.event(bit_index(regs.INT_DRAIN_DONE), env.cycle, env.cycle + 100000)
    drain.started = env.cycle
    await env.cycles(IDLE_DRAIN_LINK * 4)
    status = await env.read_reg(regs.REG_DRAIN_STATUS)
    env.log.info("strobes: DRAIN_STATUS %#x with packets of row 0 held at output %d", status,
                 held_output)
    if status & 1:
        env.error(f"row 0 reported drained while its packets were held at output {held_output}")
    env.sinks[held_output].pause = False
    try:
        waited = await wait_register(env, regs.REG_DRAIN_STATUS, 0, 1, IDLE_DRAIN_LINK * 4,
                                     "row 0 drained")
    except AssertionError as failure:
        env.error(f"drain with the index byte unwritten: {failure}")
        waited = None
    state = await read_state(env)
    env.log.info("strobes: DRAIN_STATUS %#x, ROW_PENDING %#x after %s link cycles",
                 state["DRAIN_STATUS"], state["ROW_PENDING"], waited)
    if state["DRAIN_STATUS"] != 1:
        env.error(f"DRAIN_STATUS reads {state['DRAIN_STATUS']:#x}, expected row 0 only")
    if state["ROW_PENDING"]:
        env.error(f"ROW_PENDING reads {state['ROW_PENDING']:#x} after row 0 drained")

    # Resume row 0 the same way and restart its adapter in the new epoch
    if state["DRAIN_STATUS"] & 1:
        await drain.read_epoch()
        if drain.epoch != drain.before ^ 1:
            env.error(f"ROW_EPOCH bit 0 is {drain.epoch} after the drain, expected "
                      f"{drain.before ^ 1}")
        drain.reset_adapter()
        await drain.wait_base()
        await expect_write(env, "DRAIN_CTRL", regs.REG_DRAIN_CTRL, GO | RESUME | index, GO_BYTE,
                           0, "index byte not written, row 0 resumed")
        status = await env.read_reg(regs.REG_DRAIN_STATUS)
        if status:
            env.error(f"DRAIN_STATUS reads {status:#x} after the resume of row 0")
    drain.adapter.stopped = False
    drain.adapter.blocked = False

    # Expect every command with all bytes and an index of NUM_PORTS or more refused
    for name, address in COMMANDS:
        for index in outside:
            await expect_write(env, name, address, GO | index, ALL_BYTES, 1,
                               f"index {index} refused")
    if not outside:
        env.log.info("strobes: no index of NUM_PORTS or more fits at %d ports", ports)
    state = await read_state(env)
    if state["ROW_PENDING"] or state["DRAIN_STATUS"] or state["COMMIT_ERROR"]:
        env.error(f"refused commands left ROW_PENDING {state['ROW_PENDING']:#x}, DRAIN_STATUS "
                  f"{state['DRAIN_STATUS']:#x}, COMMIT_ERROR {state['COMMIT_ERROR']:#x}")

    # Expect the held packets sent, which a drain with discard would have dropped
    await env.drain(limit=4000, statistics=False)
    kept = [packet.ident for packet in held if held_output in packet.delivered]
    env.log.info("strobes: %d of %d held packets of row 0 sent after the drain", len(kept),
                 len(held))
    if len(kept) != len(held):
        env.error(f"only packets {kept} of the {len(held)} held at output {held_output} were "
                  f"sent, so the drain took the unwritten discard byte as set")

    # Expect clean traffic through every row afterwards
    for src in range(ports):
        for out in range(ports):
            env.offer(env.new_packet(src, 1 << out, 0,
                                     env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await env.drain(limit=6000)
    env.finish()

