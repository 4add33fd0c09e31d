"""Header checks, length mismatches and a gap inside a packet."""

import cocotb

from contain import ENABLE_RACE, everyone
from drain import drain_row
from fabric_env import FabricEnv
from mcq_defs import D, MAX_BYTES, MIN_BYTES
from mcq_regs import bit_index, regs
from model import DELIVER, DROP_DISABLED, DROP_ERROR, DROP_MARKED, DROP_PROTOCOL
from stats_model import SETTLE

LINK_LOSS = regs.INT_LINK_LOSS
LINK_LOSS_BIT = bit_index(regs.INT_LINK_LOSS)
INPUT_DROPS = ("IN_LINK_LOSS", "IN_LENGTH", "IN_PROTO", "IN_DISABLED")


async def run_cases(env, cases, good_between=2):
    """Send each faulty packet between good ones on random flows, then drain."""
    ports = env.num_ports
    for name, make, outcome in cases:
        src = env.rng.randrange(ports)
        out = env.rng.randrange(ports)
        for _ in range(good_between):
            env.offer(env.new_packet(src, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
        packet = make(env, src, out)
        predicted = env.model.predict(packet)
        if predicted != outcome:
            env.error(f"case {name}: model predicts {predicted}, case expects {outcome}")
        env.log.info("case %s: input %d, mask %#x, length %d, %d words sent, expect %s",
                     name, src, packet.mask, packet.length, len(packet.words), outcome)
        env.offer(packet)
        for _ in range(good_between):
            env.offer(env.new_packet(src, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
        await env.cycles(40)
    await env.drain(limit=8000)


def packet(**fields):
    def make(env, src, out):
        mask = fields.get("mask", 1 << out)
        return env.new_packet(src, mask, fields.get("cls", 0), fields.get("length", 96),
                              sent_words=fields.get("sent_words"),
                              crc_ok=fields.get("crc_ok", True),
                              tuser_word=fields.get("tuser_word"))
    return make


def gap(after, cycles, **fields):
    fields.setdefault("length", MAX_BYTES)
    made = packet(**fields)

    def make(env, src, out):
        built = made(env, src, out)
        built.gap_after = after
        built.gap_cycles = cycles
        return built
    return make


@cocotb.test()
async def test_header_checks(dut):
    env = FabricEnv(dut, seed=601, credit_delay=8, cycle_limit=20000)
    await env.start()
    cases = [
        ("crc", packet(crc_ok=False), DROP_PROTOCOL),
        ("class", packet(cls=1), DROP_PROTOCOL),
        ("length zero", packet(length=0, sent_words=1), DROP_PROTOCOL),
        ("length over", packet(length=MAX_BYTES + 4, sent_words=D["MAX_WORDS"] + 1), DROP_PROTOCOL),
        ("mask empty", packet(mask=0), DROP_PROTOCOL),
        ("length odd", packet(length=98), DROP_MARKED),
        ("length short", packet(length=16), DROP_MARKED),
        ("length short odd", packet(length=2), DROP_MARKED),
        ("normal", packet(length=MIN_BYTES), DELIVER),
        ("normal max", packet(length=MAX_BYTES), DELIVER),
        ("multicast odd", packet(mask=0x5 << 1, length=70), DROP_MARKED),
    ]
    await run_cases(env, cases)
    env.finish()


@cocotb.test()
async def test_header_mask_range(dut):
    env = FabricEnv(dut, seed=602, credit_delay=8, cycle_limit=20000)
    await env.start()
    if env.num_ports == D["HDR_MASK_W"]:
        env.log.info("mask range: every mask bit names a port at %d ports, nothing to check",
                     env.num_ports)
        return
    cases = [
        ("mask bit at NUM_PORTS", packet(mask=1 << env.num_ports), DROP_PROTOCOL),
        ("mask top bit", packet(mask=1 << (D["HDR_MASK_W"] - 1) | 1), DROP_PROTOCOL),
    ]
    await run_cases(env, cases)
    env.finish()


@cocotb.test()
async def test_header_disabled_output(dut):
    env = FabricEnv(dut, seed=603, credit_delay=8, cycle_limit=20000)
    await env.start()
    disabled = env.rng.randrange(env.num_ports)
    enables = ((1 << env.num_ports) - 1) & ~(1 << disabled)
    await env.write_reg(regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    await env.cycles(64)
    cases = [("disabled output", packet(mask=1 << disabled), DROP_MARKED)] * 4
    await run_cases(env, cases)
    env.finish()


@cocotb.test()
async def test_length_mismatch(dut):
    env = FabricEnv(dut, seed=604, credit_delay=8, cycle_limit=20000)
    await env.start()
    cases = [
        ("tlast early", packet(length=160, sent_words=3), DROP_ERROR),
        ("tlast on first word", packet(length=320, sent_words=1), DROP_ERROR),
        ("tlast late", packet(length=96, sent_words=6), DROP_ERROR),
        ("tlast late one word", packet(length=32, sent_words=2), DROP_ERROR),
        ("tuser middle", packet(length=160, tuser_word=2), DROP_ERROR),
        ("tuser last", packet(length=160, tuser_word=4), DROP_ERROR),
        ("tuser one word", packet(length=32, tuser_word=0), DROP_ERROR),
    ]
    await run_cases(env, cases)
    env.finish()


@cocotb.test()
async def test_link_gap(dut):
    env = FabricEnv(dut, seed=605, credit_delay=8, cycle_limit=20000)
    await env.start()
    cases = [
        ("gap after word 1", gap(1, 1), DROP_ERROR),
        ("gap after word 1, long", gap(1, 20), DROP_ERROR),
        ("gap after word 5", gap(5, 3), DROP_ERROR),
        ("gap in a 4-word packet", gap(1, 2, length=128), DROP_ERROR),
    ]
    await run_cases(env, cases)
    env.finish()


async def clear_link_loss(env):
    await env.write_reg(regs.REG_INT_STATUS, LINK_LOSS)
    status = await env.read_reg(regs.REG_INT_STATUS)
    if status & LINK_LOSS:
        env.error(f"INT_STATUS {status:#04x}, LINK_LOSS still set after the clear")


async def check_inputs(env, what):
    """Compare the input drop counters of every row and the LINK_LOSS cause with the model."""
    await env.cycles(SETTLE)
    packets = list(env.scoreboard.packets.values())
    values, causes = env.stats.expected(packets, env.scoreboard.cut, env.cycle)

    # Read the drop counters of every row
    seen_loss = 0
    for row in range(env.num_ports):
        for name in INPUT_DROPS:
            address = env.stats_address(row, name)
            seen = await env.read_reg(address)
            want = values.get(address)
            low, high = (want.low, want.high) if want else (0, 0)
            if not low <= seen <= high:
                env.error(f"{what}: {name} of input {row} reads {seen}, model expects "
                          + (f"{low}" if low == high else f"{low} to {high}"))
            elif seen:
                env.log.info("%s: %s of input %d reads %d as expected", what, name, row, seen)
            if name == "IN_LINK_LOSS":
                seen_loss += seen

    # Check the cause
    status = await env.read_reg(regs.REG_INT_STATUS)
    want = causes[LINK_LOSS_BIT]
    seen = (status >> LINK_LOSS_BIT) & 1
    if want is None:
        env.log.info("%s: LINK_LOSS is %d, left free by timing", what, seen)
    elif seen != want:
        env.error(f"{what}: LINK_LOSS cause is {seen}, model expects {want} "
                  f"(INT_STATUS {status:#04x})")
    env.log.info("%s: %d packets closed by a filler word in all, LINK_LOSS %d", what,
                 seen_loss, seen)


async def drain_and_check(env, what):
    if await env.drain(limit=8000):
        env.log.info("%s: every packet accounted for and every credit returned", what)
    await check_inputs(env, what)


async def lose_link_in_open_packet(env, extra=()):
    """Close an open packet by a gap, so the counters and the cause move this time."""
    env.log.info("contrast: gap inside a packet that is open in its crosspoint")
    cases = [("gap in a good packet", gap(2, 4), DROP_ERROR)] + list(extra)
    await run_cases(env, cases)
    await check_inputs(env, "contrast")
    status = await env.read_reg(regs.REG_INT_STATUS)
    if not status & LINK_LOSS:
        env.error(f"contrast: INT_STATUS {status:#04x} without LINK_LOSS after a gap in an "
                  f"open packet")


@cocotb.test()
async def test_gap_disabled_input(dut):
    env = FabricEnv(dut, seed=606, credit_delay=8, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    row = env.rng.randrange(ports)
    other = (row + 1) % ports
    out = env.rng.randrange(ports)
    await clear_link_loss(env)

    # Disable the input while its link is idle
    enables = everyone(env) & ~(1 << row)
    await env.write_reg(regs.REG_IN_ENABLE, enables)
    env.model.in_enable = enables
    await env.cycles(ENABLE_RACE)

    # Send gaps inside packets that header rule 1 drops
    dropped = []
    for name, make in (("gap after word 2", gap(2, 4)),
                       ("long gap after word 1", gap(1, 20)),
                       ("no gap", packet(length=MAX_BYTES)),
                       ("gap after word 5", gap(5, 3))):
        made = make(env, row, out)
        if env.model.predict(made) != DROP_DISABLED:
            env.error(f"case {name}: model predicts {env.model.predict(made)}, expected "
                      f"{DROP_DISABLED}")
        env.log.info("disabled input %d: case %s, %d words sent, gap after %s", row, name,
                     len(made.words), made.gap_after)
        env.offer(made)
        dropped.append(made)

    # Send good packets on another input meanwhile
    for _ in range(4):
        env.offer(env.new_packet(other, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await drain_and_check(env, "disabled input")
    for made in dropped:
        if made.outcome != DROP_DISABLED:
            env.error(f"packet {made.ident} of the disabled input sent as {made.outcome}")

    # Enable the input again through a row drain
    drain = await drain_row(env, row, commit=True, resume=False, in_step=False)
    await env.write_reg(regs.REG_IN_ENABLE, everyone(env))
    env.model.in_enable = everyone(env)
    await drain.resume()

    # Send good packets on the row, then a gap in an open one
    env.log.info("disabled input %d: enabled again, sending good packets", row)
    for _ in range(4):
        env.offer(env.new_packet(row, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await drain_and_check(env, "enabled input")
    await lose_link_in_open_packet(env)
    env.finish()


@cocotb.test()
async def test_gap_protocol_drop(dut):
    env = FabricEnv(dut, seed=607, credit_delay=8, cycle_limit=30000)
    await env.start()
    await clear_link_loss(env)

    # Send gaps inside packets that header rule 2 drops
    cases = [
        ("crc, gap after word 2", gap(2, 4, crc_ok=False), DROP_PROTOCOL),
        ("crc, long gap after word 1", gap(1, 20, crc_ok=False), DROP_PROTOCOL),
        ("class, gap after word 3", gap(3, 2, cls=1), DROP_PROTOCOL),
        ("mask empty, gap after word 1", gap(1, 3, mask=0), DROP_PROTOCOL),
        ("length over, gap after word 9",
         gap(9, 2, length=MAX_BYTES + 4, sent_words=D["MAX_WORDS"] + 1), DROP_PROTOCOL),
    ]
    if env.num_ports < D["HDR_MASK_W"]:
        cases.append(("mask bit at NUM_PORTS, gap after word 4",
                      gap(4, 2, mask=1 << env.num_ports), DROP_PROTOCOL))
    await run_cases(env, cases)
    await check_inputs(env, "protocol drop")
    await lose_link_in_open_packet(env)
    env.finish()


@cocotb.test()
async def test_gap_after_length(dut):
    env = FabricEnv(dut, seed=608, credit_delay=8, cycle_limit=30000)
    await env.start()
    await clear_link_loss(env)

    # Send gaps among the extra words of packets that ran past their length
    cases = [
        ("gap right after the declared last word", gap(3, 3, length=96, sent_words=6), DROP_ERROR),
        ("gap among the extra words", gap(4, 5, length=96, sent_words=6), DROP_ERROR),
        ("gap before the extra tlast", gap(5, 2, length=96, sent_words=6), DROP_ERROR),
        ("long gap after a one-word packet", gap(1, 20, length=32, sent_words=3), DROP_ERROR),
        ("gap after a 10-word packet", gap(10, 3, length=MAX_BYTES, sent_words=12), DROP_ERROR),
    ]
    await run_cases(env, cases)
    await check_inputs(env, "overlong packet")

    # Close an overlong packet by a gap before its declared last word
    inside = ("gap inside the declared words", gap(1, 3, length=96, sent_words=6), DROP_ERROR)
    await lose_link_in_open_packet(env, [inside])
    env.finish()
