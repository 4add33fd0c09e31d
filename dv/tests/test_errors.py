"""Header checks, length mismatches and a gap inside a packet."""

import cocotb

from fabric_env import FabricEnv
from mcq_defs import D, MAX_BYTES, MIN_BYTES
from mcq_regs import regs
from model import DELIVER, DROP_ERROR, DROP_MARKED, DROP_PROTOCOL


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

    def gap(after, cycles, length=MAX_BYTES):
        def make(env, src, out):
            made = env.new_packet(src, 1 << out, 0, length)
            made.gap_after = after
            made.gap_cycles = cycles
            return made
        return make
    cases = [
        ("gap after word 1", gap(1, 1), DROP_ERROR),
        ("gap after word 1, long", gap(1, 20), DROP_ERROR),
        ("gap after word 5", gap(5, 3), DROP_ERROR),
        ("gap in a 4-word packet", gap(1, 2, length=128), DROP_ERROR),
    ]
    await run_cases(env, cases)
    env.finish()
