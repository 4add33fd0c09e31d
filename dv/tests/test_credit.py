"""Credit sideband: loss and corruption, and the switch's share of the credit loop."""

import cocotb

from adapter import decode_credit, group_slots
from credit_tap import run_loss
from fabric_env import FabricEnv
from mcq_defs import MODE_ONE

LOOP_BUDGET = 24

# Crosspoint write to read command of an idle column, in core cycles
SCHEDULE_CORE_CYCLES = 4
CORE_PER_LINK = 2560 / 2222


@cocotb.test()
async def test_credit_loss(dut):
    await run_loss(dut, 501, MODE_ONE, "credit loss")


@cocotb.test()
async def test_credit_loop(dut):
    env = FabricEnv(dut, seed=502, cycle_limit=20000)
    await env.start()
    await env.cycles(64)
    worst = 0
    pairs = [(env.rng.randrange(env.num_ports), env.rng.randrange(env.num_ports))
             for _ in range(8)]
    for src, out in pairs:
        adapter = env.adapters[src]
        seen = {}

        def tap(port, word, cycle, src=src, out=out, seen=seen):
            fields = decode_credit(word)
            if port == src and adapter.accepts(fields) and "count" not in seen:
                slots = group_slots(adapter.mode, fields["group"])
                for (column, cls), count in zip(slots, fields["counts"]):
                    if (column, cls) == (out, 0) and count != adapter.saved[out][0]:
                        seen["count"] = cycle
            return word
        env.credit_tap = tap
        packet = env.new_packet(src, 1 << out, 0, 32)
        env.offer(packet)
        while "count" not in seen or packet.in_cycle is None:
            if env.cycle > 19000:
                break
            await env.cycles(1)
        await env.drain(limit=2000)
        if "count" not in seen:
            env.error(f"no count arrived for input {src} output {out}")
            continue
        loop = seen["count"] - packet.in_cycle
        share = loop - SCHEDULE_CORE_CYCLES / CORE_PER_LINK
        worst = max(worst, share)
        env.log.info("credit loop: input %d output %d, last word in to count out %d link cycles, "
                     "switch share %.1f", src, out, loop, share)
    env.log.info("credit loop: worst switch share %.1f link cycles, budget %d", worst, LOOP_BUDGET)
    if worst > LOOP_BUDGET:
        env.error(f"switch share of the credit loop {worst:.1f} link cycles, budget {LOOP_BUDGET}")
    env.finish()

