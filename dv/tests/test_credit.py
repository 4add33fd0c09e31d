"""Credit sideband: loss and corruption, and the switch's share of the credit loop."""

import cocotb
from cocotb.triggers import RisingEdge

from adapter import decode_credit, group_count, group_slots
from credit_tap import run_loss
from fabric_env import FabricEnv, knob
from mcq_defs import MODE_FOUR, MODE_ONE
from model import class_count
from traffic import stream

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


class SidebandWords:
    """Every word that moves on each credit port, with its link cycle."""

    def __init__(self, env):
        self.env = env
        self.words = [[] for _ in range(env.num_ports)]
        self.ready_cycles = [0] * env.num_ports

    async def run(self, first, last):
        """Record from now on, and count the ready cycles from `first` to before `last`."""
        dut = self.env.dut
        ports = range(self.env.num_ports)
        while self.env.cycle < last:
            await RisingEdge(dut.link_clk)
            valid = int(dut.m_credit_tvalid.value)
            ready = int(dut.m_credit_tready.value)
            counted = first <= self.env.cycle < last
            for port in ports:
                if not (ready >> port) & 1:
                    continue
                if counted:
                    self.ready_cycles[port] += 1
                if (valid >> port) & 1:
                    word = int(getattr(dut, f"m_credit_p{port}_tdata").value)
                    self.words[port].append((self.env.cycle, word))


# Check one port's words against the word selection rule
# A word is either a sweep word of the group at the pointer, which then moves on,
# or a word of a group whose counts differ from the last word of that group.
# No two words in a row are other than sweep words. The pointer's start is free.
def selection_break(words, groups):
    states = {(pointer, after) for pointer in range(groups) for after in (False, True)}
    last_counts = {}
    for index, (_, group, counts) in enumerate(words):
        changed = group not in last_counts or last_counts[group] != counts
        following = set()
        for pointer, after_changed in states:
            if group == pointer:
                following.add(((pointer + 1) % groups, False))
            if changed and not after_changed:
                following.add((pointer, True))
        last_counts[group] = counts
        if not following:
            return index
        states = following
    return None


@cocotb.test()
async def test_sideband_rate(dut):
    env = FabricEnv(dut, seed=503, mode=MODE_FOUR, credit_delay=8, cycle_limit=60000)
    await env.start()
    ports = env.num_ports
    groups = group_count(MODE_FOUR, ports)
    bound = 2 * groups
    length = knob("MCQ_RATE_CYCLES", 3000)
    warmup = length // 5

    # Load every row with one-word unicast, so counts change about as often as words leave
    start = env.cycle
    everyone = list(range(ports))
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "min", load=0.9, start=start,
                               stop=start + length, classes=class_count(MODE_FOUR)))
    monitor = SidebandWords(env)
    first, last = start + warmup, start + length
    watcher = cocotb.start_soon(monitor.run(first, last))
    env.log.info("sideband rate: %d groups per row, one-word unicast at 0.9 load, window of "
                 "%d link cycles", groups, last - first)
    while env.cycle < last:
        await env.cycles(length // 4)
        env.log.info("sideband rate: link cycle %d of %d, %d credit words so far",
                     env.cycle - start, length, sum(len(words) for words in monitor.words))
    await watcher

    # Measure words per link cycle and the gap between words of each group
    worst_gap = 0
    least_rate = None
    for port in everyone:
        decoded = []
        for cycle, word in monitor.words[port]:
            fields = decode_credit(word)
            if not fields["crc_ok"] or fields["group"] >= groups or fields["mode"] != MODE_FOUR:
                env.error(f"credit port {port}: word {word:#018x} at link cycle {cycle} does not "
                          f"decode in four-class mode")
                continue
            decoded.append((cycle, fields["group"], tuple(fields["counts"])))
        inside = [item for item in decoded if first <= item[0] < last]
        ready = monitor.ready_cycles[port]
        rate = len(inside) / max(1, ready)
        least_rate = rate if least_rate is None else min(least_rate, rate)
        changes = 0
        sent = {}
        for cycle, group, counts in decoded:
            if cycle >= first and sent.get(group, counts) != counts:
                changes += 1
            sent[group] = counts
        gaps = []
        for group in range(groups):
            cycles = [first] + [item[0] for item in inside if item[1] == group] + [last - 1]
            gaps.append(max(later - earlier for earlier, later in zip(cycles, cycles[1:])))
        worst_gap = max(worst_gap, max(gaps))
        env.log.info("sideband rate: port %d sent %d words in %d link cycles with tready high "
                     "(%.4f a cycle), %d carried new counts, longest gap of a group %d link "
                     "cycles", port, len(inside), ready, rate, changes, max(gaps))
        if ready != last - first or len(inside) != ready:
            env.error(f"credit port {port} sent {len(inside)} words in {ready} link cycles with "
                      f"tready high out of {last - first}, expected one in every link cycle")
        for group, gap in enumerate(gaps):
            if gap > bound:
                env.error(f"credit port {port}: group {group} not sent for {gap} link cycles, "
                          f"limit {bound}")
        broken = selection_break(decoded, groups)
        if broken is not None:
            cycle, group, counts = decoded[broken]
            recent = [item[1] for item in decoded[max(0, broken - 2 * groups):broken + 1]]
            env.error(f"credit port {port}: word {broken} at link cycle {cycle} (group {group}) "
                      f"breaks the sweep order, groups before it {recent}")
    env.log.info("sideband rate: least %.4f words per link cycle, longest gap of a group %d link "
                 "cycles, limit %d (2G)", least_rate, worst_gap, bound)

    await env.drain(limit=20000)
    env.finish()

