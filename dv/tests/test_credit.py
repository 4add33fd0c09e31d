"""Credit sideband: loss and corruption, and the switch's share of the credit loop."""

import cocotb

from adapter import decode_credit, group_count, group_slots
from fabric_env import FabricEnv, knob
from traffic import stream

LOSS_RATE = 500
HEAL_LIMIT = 64
LOOP_BUDGET = 24

# Crosspoint write to read command of an idle column, in core cycles
SCHEDULE_CORE_CYCLES = 4
CORE_PER_LINK = 2560 / 2222


class LossTap:
    """Drops or corrupts one sideband word in LOSS_RATE and times the healing."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.lost = {}
        self.worst = 0
        self.losses = 0
        self.healed = 0
        self.bad_accepted = 0

    def __call__(self, port, word, cycle):
        adapter = self.env.adapters[port]
        fields = decode_credit(word)
        if self.rng.randrange(LOSS_RATE) == 0:
            self.losses += 1
            self.lost.setdefault((port, fields["group"]), cycle)
            if self.rng.random() < 0.5:
                return None
            bad = word ^ (self.rng.getrandbits(64) or 1)
            if adapter.accepts(decode_credit(bad)):
                self.bad_accepted += 1
                self.env.error(f"port {port}: corrupted word {bad:#018x} from {word:#018x} "
                               f"passes the check")
            return bad
        since = self.lost.pop((port, fields["group"]), None)
        if since is not None and adapter.accepts(fields):
            self.healed += 1
            self.worst = max(self.worst, cycle - since)
        return word


@cocotb.test()
async def test_credit_loss(dut):
    env = FabricEnv(dut, seed=501, credit_delay=8, cycle_limit=60000)
    await env.start()
    tap = LossTap(env)
    env.credit_tap = tap
    length = knob("MCQ_LOSS_CYCLES", 6000)
    start = env.cycle
    everyone = list(range(env.num_ports))
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.9,
                               start=start, stop=start + length))
    env.log.info("credit loss: one word in %d dropped or corrupted for %d link cycles",
                 LOSS_RATE, length)
    while env.cycle < start + length:
        await env.cycles(1000)
        env.log.info("credit loss: link cycle %d, %d words lost, worst healing %d link cycles",
                     env.cycle - start, tap.losses, tap.worst)
    await env.drain(limit=20000)
    groups = group_count(env.mode, env.num_ports)
    env.log.info("credit loss: %d words lost or corrupted, %d healed, worst %d link cycles "
                 "(limit %d, sweep bound %d)", tap.losses, tap.healed, tap.worst,
                 HEAL_LIMIT, 2 * groups)
    if tap.losses == 0:
        env.error("no sideband word was lost, the run is too short")
    if tap.worst > HEAL_LIMIT:
        env.error(f"a lost count took {tap.worst} link cycles to arrive, limit {HEAL_LIMIT}")
    env.finish()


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

