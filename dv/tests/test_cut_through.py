"""Cut-through column tests."""

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from drain import commit_command
from fabric_env import FabricEnv, knob
from latency import column_mode
from mcq_defs import MAX_BYTES, MIN_BYTES
from mcq_regs import regs
from model import DELIVER, DELIVER_ERRORED, DROP_ERROR
from traffic import stream


async def set_columns(env, thresholds):
    """Commit each column's mode, None meaning store-and-forward."""
    for column, threshold in enumerate(thresholds):
        cut = threshold is not None
        value = column_mode(threshold)
        address = regs.REG_COL_MODE(column)
        await env.write_reg(address, value)
        await env.write_reg(regs.REG_COL_COMMIT, commit_command(column))
        env.model.set_column(column, cut, threshold)

        # Read the shadow back
        seen = await env.read_reg(address)
        if seen != value:
            env.error(f"COL_MODE of column {column} reads {seen:#010x}, written {value:#010x}")

    pending = await env.read_reg(regs.REG_COL_PENDING)
    if pending:
        env.error(f"COL_PENDING reads {pending:#x} after the column commits")
    env.log.info("columns set: %s", ", ".join(
        "store-and-forward" if threshold is None else f"cut-through at {threshold}"
        for threshold in thresholds))


async def send_together(env, packets, limit=2000):
    """Charge the packets and queue them on one link at once, so they leave back to back."""
    src = packets[0].src
    adapter = env.adapters[src]
    start = env.cycle
    while not all(adapter.has_credit(packet, env.model.charge(packet)) for packet in packets):
        if env.cycle - start > limit:
            env.error(f"input {src}: no credit for {len(packets)} packets in {limit} link cycles")
            return
        await RisingEdge(env.dut.link_clk)
    for packet in packets:
        adapter.charge(packet, env.model.charge(packet))
        packet.sent_cycle = env.cycle
        env.scoreboard.expect(packet)
        env.inflight[src].append(packet)
        env.sources[src].send_nowait(AxiStreamFrame(tdata=list(packet.words),
                                                    tuser=list(packet.tuser)))


async def settle(env, cycles=300):
    """Let late or duplicated words show up after a drain."""
    await env.cycles(cycles)
    if env.scoreboard.outstanding():
        env.error(f"{env.scoreboard.outstanding()} packets outstanding after the drain")


async def first_word_delay(env, src, out):
    """Link cycles from the first word in to the first word out of a lone 10-word packet."""
    ready = env.egress_ready
    env.egress_ready = 1.0
    for sink in env.sinks:
        sink.pause = False
    env.trace_egress = {out}
    env.egress_cycles = {}
    packet = env.new_packet(src, 1 << out, 0, MAX_BYTES)
    env.offer(packet)
    await env.drain(limit=2000)
    env.egress_ready = ready
    env.trace_egress = set()
    moved = env.egress_cycles.get(out)
    if not moved or packet.in_cycle is None:
        env.error(f"probe packet {packet.ident} to output {out} not seen")
        return None
    return moved[0] - (packet.in_cycle - packet.declared_words + 1)


@cocotb.test()
async def test_ct_first_packet(dut):
    env = FabricEnv(dut, seed=2101, credit_delay=8, cycle_limit=8000)
    await env.start()
    ports = env.num_ports
    src = 0
    out = 1 % ports
    await set_columns(env, [1] * ports)

    # Send one 2-word packet as the first after reset
    env.trace_egress = {out}
    packet = env.new_packet(src, 1 << out, 0, 64)
    env.log.info("first packet: packet %d, 2 words, input %d to output %d",
                 packet.ident, src, out)
    env.offer(packet)
    await env.drain(limit=2000)
    await settle(env)

    # Expect it once and whole
    words = env.egress_cycles.get(out, [])
    env.log.info("first packet: output %d moved %d words at link cycles %s, tlast in at %s",
                 out, len(words), words, packet.in_cycle)
    if out not in packet.delivered:
        env.error(f"packet {packet.ident} never reached output {out}")
    if len(words) != packet.declared_words:
        env.error(f"output {out} moved {len(words)} words, expected {packet.declared_words}")
    env.finish()


@cocotb.test()
async def test_ct_short_after_long(dut):
    env = FabricEnv(dut, seed=2102, credit_delay=8, egress_ready=0.5, cycle_limit=20000)
    await env.start()
    ports = env.num_ports
    src = 0
    out = 1 % ports
    await set_columns(env, [1] * ports)

    # Send pairs of a 2-word and a 1-word packet on one flow
    pairs = []
    for index in range(knob("MCQ_CT_PAIRS", 8)):
        long = env.new_packet(src, 1 << out, 0, 64)
        short = env.new_packet(src, 1 << out, 0, MIN_BYTES)
        pairs.append((long, short))
        await send_together(env, [long, short])
        start = env.cycle
        while short.in_cycle is None and env.cycle - start < 200:
            await RisingEdge(dut.link_clk)
        env.log.info("short after long: pair %d, packets %d and %d, tlast in at %s and %s",
                     index, long.ident, short.ident, long.in_cycle, short.in_cycle)
        if long.in_cycle is None or short.in_cycle != long.in_cycle + 1:
            env.error(f"pair {index}: 1-word packet not accepted the link cycle after the "
                      f"2-word packet ({long.in_cycle}, {short.in_cycle})")
        await env.cycles(env.rng.randrange(0, 24))
    await env.drain(limit=4000)
    await settle(env)

    # Expect each pair once and in order
    for index, (long, short) in enumerate(pairs):
        if out not in long.delivered or out not in short.delivered:
            env.error(f"pair {index}: delivered {sorted(long.delivered)} and "
                      f"{sorted(short.delivered)}, expected output {out} for both")
        elif short.delivered[out] < long.delivered[out]:
            env.error(f"pair {index}: 1-word packet left before the 2-word packet")
    env.log.info("short after long: %d pairs, output %d moved %d words", len(pairs), out,
                 env.eg_words[out])
    if env.eg_words[out] != 3 * len(pairs):
        env.error(f"output {out} moved {env.eg_words[out]} words, expected {3 * len(pairs)}")
    env.finish()


@cocotb.test()
async def test_ct_random(dut):
    env = FabricEnv(dut, seed=2103, credit_delay=24, egress_ready=0.7, cycle_limit=200000)
    await env.start()
    ports = env.num_ports
    everyone = (1 << ports) - 1
    unicast = [1 << port for port in range(ports)]
    masks = unicast * 3 + list(range(1, everyone + 1))
    mixed = [(1, 3, 10, 0)[column % 4] for column in range(ports)]
    settings = [[1] * ports, [3] * ports, [10] * ports, mixed]
    length = knob("MCQ_CT_CYCLES", 1500)
    delays = {}

    for thresholds in settings:
        await set_columns(env, thresholds)

        # Run random traffic on every input
        start = env.cycle
        for src in range(ports):
            env.attach(src, stream(env, env.rng, src, None, "random", load=0.8, masks=masks,
                                   start=start, stop=start + length))
        sent = env.scoreboard.sent
        await env.drain(limit=20000)
        env.log.info("random: thresholds %s, %d packets, %d copies delivered so far",
                     thresholds, env.scoreboard.sent - sent, env.scoreboard.delivered)

        # Probe each column alone
        for column, threshold in enumerate(thresholds):
            delay = await first_word_delay(env, (column + 1) % ports, column)
            if delay is not None:
                delays.setdefault(max(threshold, 1), []).append(delay)
        env.log.info("random: first word delays by threshold %s", delays)
    await settle(env)

    # Expect each threshold to hold the first word until that many words are in
    # The pipeline is the same for every column, so only the differences are checked,
    # with a link cycle of slack for the clock crossing.
    mean = {threshold: sum(values) / len(values) for threshold, values in delays.items()}
    for threshold in (3, 10):
        if threshold in mean and 1 in mean and mean[threshold] - mean[1] < threshold - 2:
            env.error(f"first word at threshold {threshold} leaves {mean[threshold]:.1f} link "
                      f"cycles after it enters, against {mean[1]:.1f} at threshold 1")
    env.finish()


@cocotb.test()
async def test_ct_link_error(dut):
    env = FabricEnv(dut, seed=2104, credit_delay=8, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    src = 0
    early = 1 % ports
    late = 2 % ports
    stored = 3 % ports
    thresholds = [1] * ports
    thresholds[late] = 10
    thresholds[stored] = None
    await set_columns(env, thresholds)

    def errored(mask, length, **fields):
        packet = env.new_packet(src, mask, 0, length, sent_words=fields.get("sent_words"),
                                tuser_word=fields.get("tuser_word"))
        packet.gap_after = fields.get("gap_after")
        return packet

    last = MAX_BYTES // 32 - 1
    cases = [
        ("tuser last, 10 words", errored(1 << early, MAX_BYTES, tuser_word=last)),
        ("tuser last, 2 words", errored(1 << early, 64, tuser_word=1)),
        ("tuser word 2, 10 words", errored(1 << early, MAX_BYTES, tuser_word=2)),
        ("tuser last, threshold 10", errored(1 << late, MAX_BYTES, tuser_word=last)),
        ("tuser last, store-and-forward", errored(1 << stored, MAX_BYTES, tuser_word=last)),
        ("tuser last, multicast", errored(1 << early | 1 << stored, MAX_BYTES, tuser_word=last)),
        ("tlast after 4 of 10 words", errored(1 << early, MAX_BYTES, sent_words=4)),
        ("gap after word 3", errored(1 << early, MAX_BYTES, gap_after=3)),
    ]
    env.trace_egress = set(range(ports))

    for name, packet in cases:
        outcomes = {out: env.model.outcome_at(packet, out) for out in packet.outputs(ports)}
        env.log.info("link error: case %s, packet %d, mask %#x, %d words sent, expect %s",
                     name, packet.ident, packet.mask, len(packet.words), outcomes)
        if env.model.predict(packet) != DROP_ERROR:
            env.error(f"case {name}: model does not see the packet as errored")

        # Send the errored packet to empty crosspoints, then a good one behind it
        env.egress_cycles = {}
        env.offer(packet)
        follow = env.new_packet(src, packet.mask, 0, 96)
        env.offer(follow)
        await env.drain(limit=3000)
        await settle(env, 100)

        # Check each output against the model
        for out, outcome in outcomes.items():
            delivered = out in packet.delivered
            if delivered != (outcome == DELIVER_ERRORED):
                env.error(f"case {name}: output {out} {'sent' if delivered else 'discarded'} "
                          f"the packet, model expects {outcome}")
            if out not in follow.delivered:
                env.error(f"case {name}: good packet after it never reached output {out}")
            moved = env.egress_cycles.get(out, [])
            if delivered and moved and packet.in_cycle is not None:
                env.log.info("link error: case %s, output %d first word out at link cycle %d, "
                             "tlast in at %d", name, out, moved[0], packet.in_cycle)
        if DELIVER in outcomes.values():
            env.error(f"case {name}: model expects a clean delivery of an errored packet")
    env.finish()
