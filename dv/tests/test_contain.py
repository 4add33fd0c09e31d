"""Containment corner cases at the ports."""

import os

import cocotb
from cocotb.triggers import RisingEdge, Timer

from adapter import decode_credit, group_slots
from contain import (DISABLE_SETTLE, ENABLE_RACE, HeldSink, classify_disable, column_outstanding,
                     everyone, settle_held_output, write_enable)
from drain import commit_command, drain_row
from fabric_env import CORE_PERIOD_PS, FabricEnv, WatchdogError, knob
from latency import column_mode
from mcq_defs import COUNT_MOD, D, MAX_BYTES, MIN_BYTES, MODE_FOUR, MODE_TWO, XP_DEPTH
from mcq_regs import regs
from model import CREDIT_REFUSED, DELIVER, DROP_DISABLED, DROP_ERROR, DROP_MARKED
from stats_model import CORE_PER_LINK, DISABLED, TIMEOUT
from test_resets import flush_links
from traffic import flush_queues, sparse_masks, stream

TICK = regs.TIMEOUT_TICK
SMALL_PORTS = 4
THROUGHPUT_TARGET = 0.99
FULL_HOLD = 10000

# Run every test at 4 ports, and at 32 ports only the short set unless asked
PORTS = int(os.environ.get("MCQ_NUM_PORTS", "32"))
FULL_RUN = PORTS <= SMALL_PORTS or knob("MCQ_CONTAIN_FULL", 0)
SHORT_CYCLES = 1000 if PORTS <= SMALL_PORTS else 400


def contain_test(short=False):
    def register(function):
        return cocotb.test()(function) if FULL_RUN or short else function
    return register


def start_load(env, load, outputs, length, sizes="random", sources=None, masks=None):
    start = env.cycle
    for src in range(env.num_ports) if sources is None else sources:
        env.attach(src, stream(env, env.rng, src, outputs, sizes, load=load, start=start,
                               stop=start + length, masks=masks))


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            env.error(f"{what} not seen within {limit} link cycles")
            return False
        await RisingEdge(env.dut.link_clk)
    return True


# Check that every row got its free space back, with the switch idle
def end_check(env, name):
    short = [adapter.port for adapter in env.adapters if not adapter.settled()]
    if short:
        env.error(f"{name}: adapter free space differs from crosspoint occupancy on rows {short}")
    else:
        env.log.info("%s: adapter free space equals crosspoint occupancy on every row", name)


@contain_test(short=True)
async def test_output_disable_live(dut):
    env = FabricEnv(dut, seed=2101, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    column = env.rng.randrange(ports)
    length = knob("MCQ_CONTAIN_CYCLES", SHORT_CYCLES)

    # Run unicast to every output at full load
    start_load(env, 0.95, list(range(ports)), length)
    await env.cycles(length // 3)

    # Disable one output under load
    env.trace_egress.add(column)
    enables = everyone(env) & ~(1 << column)
    before, after = await write_enable(env, regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    env.log.info("output disable: output %d disabled at link cycles %d to %d", column,
                 before, after)
    await env.cycles(ENABLE_RACE + 16)
    kept, raced = classify_disable(env, column, before, after)
    env.log.info("output disable: %d packets written before, %d raced the write", kept, raced)

    # Expect nothing new to start on the output once the column is past its boundary
    await env.cycles(length)
    late = [cycle for cycle in env.egress_cycles.get(column, []) if cycle > after + DISABLE_SETTLE]
    if late:
        env.error(f"output {column} moved {len(late)} words more than {DISABLE_SETTLE} link "
                  f"cycles after the disable, first at {late[0]}")

    # Re-enable and send to the output again
    await env.drain(limit=8000)
    await env.write_reg(regs.REG_OUT_ENABLE, everyone(env))
    env.model.out_enable = everyone(env)
    await env.cycles(ENABLE_RACE + 16)
    for src in range(ports):
        env.offer(env.new_packet(src, 1 << column, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))

    # Read every counter of every port at the end of the full run
    env.stats_every_port = bool(knob("MCQ_CONTAIN_FULL", 0))
    await env.drain(limit=8000)
    discarded = sum(1 for packet in env.scoreboard.packets.values()
                    if column in packet.discard and column not in packet.delivered)
    env.log.info("output disable: %d packets discarded in column %d", discarded, column)
    end_check(env, "output disable")
    env.finish()


@contain_test()
async def test_output_disable_stuck(dut):
    env = FabricEnv(dut, seed=2102, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    column = env.rng.randrange(ports)
    length = knob("MCQ_CONTAIN_CYCLES", SHORT_CYCLES)

    # Run unicast to every output and stop the egress of one
    start_load(env, 0.9, list(range(ports)), length)
    await env.cycles(length // 4)
    sink = env.sinks[column]
    sink.pause = True
    env.sinks[column] = HeldSink()
    env.eg_in_packet[column] = False
    await env.cycles(length // 4)
    env.log.info("stuck egress: output %d held since link cycle %d, egress tvalid %d", column,
                 env.cycle - length // 4, (int(dut.m_axis_tvalid.value) >> column) & 1)

    # Disable it while the egress stays stuck
    enables = everyone(env) & ~(1 << column)
    before, after = await write_enable(env, regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    await env.cycles(ENABLE_RACE + 16)
    kept, raced = classify_disable(env, column, before, after)
    env.log.info("stuck egress: output %d disabled, %d packets written before, %d raced",
                 column, kept, raced)

    # Expect every count of the column back while tready is still low
    await env.cycles(length // 2)
    env.generators = [None] * ports
    await wait_for(env, lambda: column_outstanding(env, column) == 0, 4000,
                   f"every count of column {column} with its egress stuck")
    env.log.info("stuck egress: column %d counts returned by link cycle %d", column, env.cycle)

    # Release the egress and read what the port ends with
    sink.pause = False
    await env.cycles(200)
    whole, ended = settle_held_output(env, column, sink, DISABLED)
    env.sinks[column] = sink
    env.log.info("stuck egress: output %d sent %d whole packets and %d ended by a filler word "
                 "after the release", column, whole, ended)
    if ended > 1:
        env.error(f"output {column} ended {ended} packets with a filler word, at most one was open")

    # Re-enable the output and use it again
    await env.write_reg(regs.REG_OUT_ENABLE, everyone(env))
    env.model.out_enable = everyone(env)
    await env.cycles(ENABLE_RACE + 16)
    for src in range(ports):
        env.offer(env.new_packet(src, 1 << column, 0, MAX_BYTES))
    await env.drain(limit=8000)

    # Expect the packets ended by a filler word out of OUT_POISONED and OUT_PKTS
    poisoned = await env.read_reg(env.stats_address(column, "OUT_POISONED"))
    sent_poisoned = sum(1 for packet in env.scoreboard.packets.values()
                        if column in packet.poisoned)
    env.log.info("stuck egress: OUT_POISONED of output %d reads %d, %d packets sent with tuser",
                 column, poisoned, sent_poisoned)
    if poisoned != sent_poisoned:
        env.error(f"OUT_POISONED of output {column} reads {poisoned}, {sent_poisoned} packets "
                  f"were sent with tuser and {ended} ended by a filler word")
    end_check(env, "stuck egress")
    env.finish()


@contain_test()
async def test_input_disable(dut):
    env = FabricEnv(dut, seed=2103, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    row = env.rng.randrange(ports)
    out = (row + 1) % ports
    length = knob("MCQ_CONTAIN_CYCLES", SHORT_CYCLES)
    others = [src for src in range(ports) if src != row]
    start_load(env, 0.8, list(range(ports)), length, sources=others)

    # Open a 10-word packet on the row and disable the input after two words
    open_packet = env.new_packet(row, 1 << out, 0, MAX_BYTES)
    env.offer(open_packet)
    await wait_for(env, lambda: env.in_words[row] >= 2 or open_packet.in_cycle is not None,
                   500, f"input {row} inside its packet")
    enables = everyone(env) & ~(1 << row)
    before, after = await write_enable(env, regs.REG_IN_ENABLE, enables)
    env.model.in_enable = enables
    env.log.info("input disable: input %d disabled at link cycles %d to %d, %d words of packet "
                 "%d in", row, before, after, env.in_words[row], open_packet.ident)

    # Send more packets on the disabled row, which are dropped unwritten
    dropped = [env.new_packet(row, 1 << ((row + k) % ports), 0, MAX_BYTES) for k in range(4)]
    for packet in dropped:
        env.offer(packet)
    await wait_for(env, lambda: all(packet.in_cycle is not None for packet in dropped), 1000,
                   f"dropped packets through input {row}")
    await env.cycles(ENABLE_RACE + 200)

    # Expect the open packet closed unless its last word came before the write
    finished = open_packet.in_cycle is not None and open_packet.in_cycle < before
    if finished:
        env.log.info("input disable: packet %d finished before the disable", open_packet.ident)
    elif out in open_packet.delivered:
        env.error(f"packet {open_packet.ident} open at the input disable was sent whole")
    else:
        open_packet.outcome = DROP_ERROR
        open_packet.link_lost = True
        env.log.info("input disable: packet %d closed as for link loss", open_packet.ident)
    for packet in dropped:
        if packet.outcome != DROP_DISABLED:
            env.error(f"packet {packet.ident} sent after the disable predicted {packet.outcome}")

    # Recover the row by a drain, an adapter reset and the enable
    drain = await drain_row(env, row, commit=True, resume=False, in_step=False)
    await env.write_reg(regs.REG_IN_ENABLE, everyone(env))
    env.model.in_enable = everyone(env)
    await drain.resume()
    for k in range(ports):
        env.offer(env.new_packet(row, 1 << k, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await env.drain(limit=8000)
    for k in range(ports):
        if not any(packet.src == row and k in packet.delivered and packet.sent_cycle > after
                   and packet.outcome == DELIVER for packet in env.scoreboard.packets.values()):
            env.error(f"input {row} sent nothing to output {k} after it was enabled again")
    end_check(env, "input disable")
    env.finish()


async def set_timeout(env, ticks):
    await env.write_reg(regs.REG_HOL_TIMEOUT, ticks)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)


def link_cycles(core_cycles):
    return int(core_cycles / CORE_PER_LINK)


# Fill one crosspoint per row towards a held output, one packet each
async def fill_heads(env, column, rows, length=MAX_BYTES):
    heads = [env.new_packet(row, 1 << column, 0, length) for row in rows]
    for packet in heads:
        env.offer(packet)
    await wait_for(env, lambda: all(packet.in_cycle is not None for packet in heads), 1000,
                   f"head packets to output {column}")
    return heads


@contain_test()
async def test_hol_timeout(dut):
    env = FabricEnv(dut, seed=2104, credit_delay=8, cycle_limit=60000)
    await env.start()
    ports = env.num_ports
    column = env.rng.randrange(ports)
    # Use one tick at 32 ports to keep the run short, which leaves no floor to test
    ticks = knob("MCQ_TIMEOUT_TICKS", 2 if ports <= SMALL_PORTS else 1)
    rows = [row for row in range(ports) if row != column][:8]
    limit_core = ticks * TICK
    floor_core = (ticks - 1) * TICK
    await set_timeout(env, ticks)
    env.log.info("timeout: HOL_TIMEOUT %d ticks, output %d held, rows %s", ticks, column, rows)

    # Time out the heads of a held output while the other outputs run
    others = [out for out in range(ports) if out != column]
    start_load(env, 0.8, others, link_cycles(limit_core) * 3, sources=rows)
    sink = env.sinks[column]
    sink.pause = True
    heads = await fill_heads(env, column, rows)
    for packet in heads:
        packet.discard[column] = (TIMEOUT, False)
    returned = {}

    # Wait until at most the packet in progress at the column holds its count
    def watch():
        for packet in heads:
            if packet.ident not in returned and not env.adapters[packet.src].sizes[column][0]:
                returned[packet.ident] = env.cycle
        return len(returned) >= len(heads) - 1
    last_in = max(packet.in_cycle for packet in heads)
    bound = link_cycles(limit_core + TICK // 4) + 200
    await wait_for(env, watch, bound, f"timeouts of the heads at output {column}")
    env.log.info("timeout: %d of %d heads freed with the egress held, last at %d link cycles "
                 "after the last head arrived", len(returned), len(heads),
                 max(returned.values(), default=last_in) - last_in)

    # Check the age of every head that was discarded rather than sent
    sink.pause = False
    await env.drain(limit=8000)
    for packet in heads:
        cycle = returned.get(packet.ident)
        if cycle is None or column in packet.delivered:
            continue
        age = (cycle - packet.in_cycle) * CORE_PER_LINK
        if age < floor_core:
            env.error(f"packet {packet.ident} freed {age:.0f} core cycles after its last word, "
                      f"below the floor of {floor_core}")

    # Serve a second set of heads just before their timeout
    # They are released at three quarters of the floor, so none may be discarded.
    if floor_core:
        sink.pause = True
        fresh = await fill_heads(env, column, rows)
        await env.cycles(link_cycles(floor_core * 3 // 4))
        sink.pause = False
        await env.drain(limit=8000)
        early = [packet.ident for packet in fresh if column not in packet.delivered]
        if early:
            env.error(f"packets {early} discarded before the timeout floor")
    else:
        env.log.info("timeout: one tick has no floor, heads served before it not tested")

    # Release a third set around the timeout, so some requests cross a grant
    sink.pause = True
    crossing = await fill_heads(env, column, rows)
    for packet in crossing:
        packet.discard[column] = (TIMEOUT, False)
    await env.cycles(link_cycles(limit_core) - 20 + env.rng.randrange(40))
    sink.pause = False
    await env.drain(limit=8000)
    served = sum(1 for packet in crossing if column in packet.delivered)
    env.log.info("timeout: released around the timeout, %d of %d heads sent and %d discarded",
                 served, len(crossing), len(crossing) - served)
    await set_timeout(env, 0)
    end_check(env, "timeout")
    env.finish()


@contain_test(short=True)
async def test_multicast_held_output(dut):
    env = FabricEnv(dut, seed=2105, credit_delay=8, cycle_limit=80000)
    await env.start()
    ports = env.num_ports
    column = env.rng.randrange(ports)
    # Hold for the full 10,000 link cycles at 4 ports, and for 1,000 at 32 to keep the run short
    hold = knob("MCQ_HOLD_CYCLES", FULL_HOLD if ports <= SMALL_PORTS else 1000)
    warmup = min(1000, hold // 4)
    others = [out for out in range(ports) if out != column]

    # Offer unicast to the other outputs and multicast to all outputs
    start = env.cycle
    unicast_load = 0.6
    broadcasts = max(2, hold // 800)
    unicast = []
    multicast = []

    def recorded(generator):
        for packet in generator:
            unicast.append(packet)
            yield packet
    for src in range(ports):
        env.attach(src, recorded(stream(env, env.rng, src, others, "random", load=unicast_load,
                                        start=start, stop=start + hold)))
        # Spread each input's multicast packets over the hold, so the copies of all
        # inputs do not reach the other outputs as one burst
        for arrival in sorted(start + env.rng.randrange(hold) for _ in range(broadcasts)):
            packet = env.new_packet(src, everyone(env), 0,
                                    env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4),
                                    arrival=arrival)
            multicast.append(packet)
            env.offer(packet)
    sink = env.sinks[column]
    sink.pause = True
    env.log.info("held multicast: output %d held for %d link cycles, %d multicast packets per "
                 "input, unicast load %.2f on the others", column, hold, broadcasts, unicast_load)
    while env.cycle < start + hold:
        await env.cycles(1000)
        env.log.info("held multicast: link cycle %d of %d", env.cycle - start, hold)

    # Compare the unicast words delivered with an ideal output-queued switch
    # The ideal switch carries the multicast copies to the other outputs as well, so
    # unicast words wait behind them there too. Only unicast words are counted, each
    # at the link cycle it moves, the words of a packet leaving on consecutive cycles.
    window = (start + warmup, start + hold)

    def inside(first, last):
        return max(0, min(last, window[1]) - max(first, window[0]))
    free_at = [0] * ports
    offered = [0] * ports
    delivered = [0] * ports
    unicast_idents = {packet.ident for packet in unicast}
    for packet in sorted(unicast + multicast, key=lambda item: item.arrival):
        words = packet.declared_words
        for out in packet.outputs(ports):
            if out == column:
                continue
            begin = max(packet.arrival, free_at[out])
            free_at[out] = begin + words
            if packet.ident in unicast_idents:
                offered[out] += inside(begin, begin + words)
                last = packet.delivered.get(out)
                if last is not None:
                    delivered[out] += inside(last - words + 1, last + 1)
    worst = min((delivered[out] / offered[out], out) for out in others if offered[out])
    env.log.info("held multicast: worst unicast output %d at %.4f of offered load", worst[1],
                 worst[0])
    if hold < FULL_HOLD:
        env.log.info("held multicast: a hold under %d link cycles is too short to check the "
                     "target of %.2f", FULL_HOLD, THROUGHPUT_TARGET)
    elif worst[0] < THROUGHPUT_TARGET:
        env.error(f"output {worst[1]} delivered {worst[0]:.4f} of its offered unicast load "
                  f"while output {column} was held, target {THROUGHPUT_TARGET}")

    # Release the output and expect every copy once and in order
    released = env.cycle
    sink.pause = False
    await env.drain(limit=30000)
    missing = [packet.ident for packet in env.scoreboard.packets.values()
               if packet.mask == everyone(env) and set(packet.delivered) != set(range(ports))]
    if missing:
        env.error(f"multicast packets {missing[:8]} not delivered at every output")
    early = [packet.ident for packet in multicast
             if packet.delivered.get(column, released) < released]
    if early:
        env.error(f"multicast packets {early[:8]} left held output {column} before its release")
    held_copies = sum(1 for packet in multicast if column in packet.delivered)
    env.log.info("held multicast: %d multicast packets, each delivered at all %d outputs, %d at "
                 "output %d within %d link cycles of its release", len(multicast), ports,
                 held_copies, column, max((packet.delivered.get(column, released) - released
                                           for packet in multicast), default=0))
    end_check(env, "held multicast")
    env.finish()


@contain_test()
async def test_link_loss_under_load(dut):
    env = FabricEnv(dut, seed=2106, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    length = knob("MCQ_CONTAIN_CYCLES", SHORT_CYCLES)
    unicast_row, multicast_row = env.rng.sample(range(ports), 2)
    others = [src for src in range(ports) if src not in (unicast_row, multicast_row)]
    start_load(env, 1.0, list(range(ports)), length, sources=others)
    await env.cycles(length // 3)

    # Lose the link inside a unicast and a multicast packet
    broken = []
    for row, mask in ((unicast_row, 1 << env.rng.randrange(ports)),
                      (multicast_row, everyone(env) & ~(1 << multicast_row))):
        before = env.new_packet(row, mask, 0, MAX_BYTES)
        packet = env.new_packet(row, mask, 0, MAX_BYTES)
        packet.gap_after = env.rng.randrange(1, packet.declared_words - 1)
        packet.gap_cycles = env.rng.randrange(1, 6)
        after = env.new_packet(row, mask, 0, MAX_BYTES)
        for item in (before, packet, after):
            env.offer(item)
        broken.append(packet)
        env.log.info("link loss: input %d mask %#x, gap after word %d for %d link cycles",
                     row, mask, packet.gap_after, packet.gap_cycles)
    await env.drain(limit=10000)
    for packet in broken:
        if packet.outcome != DROP_ERROR:
            env.error(f"packet {packet.ident} with a gap predicted {packet.outcome}")
        if packet.delivered:
            env.error(f"packet {packet.ident} closed by a filler word reached outputs "
                      f"{sorted(packet.delivered)} of store-and-forward columns")
    env.log.info("link loss: %d packets closed by a filler word, %d of them sent, %d other "
                 "packets delivered under load", len(broken),
                 sum(1 for packet in broken if packet.delivered),
                 sum(1 for packet in env.scoreboard.packets.values()
                     if packet.delivered and packet not in broken))
    end_check(env, "link loss")
    env.finish()


async def set_cut_through(env, column, threshold):
    await env.write_reg(regs.REG_COL_MODE(column), column_mode(threshold))
    await env.write_reg(regs.REG_COL_COMMIT, commit_command(column))
    env.model.set_column(column, True, threshold)


@contain_test()
async def test_one_word_burst_late_error(dut):
    env = FabricEnv(dut, seed=2107, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    column = env.rng.randrange(ports)
    count = knob("MCQ_BURST_PACKETS", 8)
    await set_cut_through(env, column, 1)

    # Send one-word packets from every input to one output back to back
    start = env.cycle
    for src in range(ports):
        for index in range(count):
            env.offer(env.new_packet(src, 1 << column, 0, MIN_BYTES, arrival=start + index))
    env.log.info("late error: %d one-word packets from each of %d inputs to output %d", count,
                 ports, column)
    await env.drain(limit=20000)

    # Flag the last word of a long packet after cut-through began, one row at a time
    # Every row is tried in the full run, four otherwise.
    rows = env.rng.sample(range(ports), ports if knob("MCQ_CONTAIN_FULL", 0) else min(ports, 4))
    words = D["MAX_WORDS"]
    delays = []
    for row in rows:
        packet = env.new_packet(row, 1 << column, 0, MAX_BYTES, tuser_word=words - 1)
        env.offer(packet)
        await env.drain(limit=2000, statistics=False)
        if column not in packet.delivered or column not in packet.poisoned:
            env.error(f"packet {packet.ident} from input {row} with a link error on its last "
                      f"word not sent with tuser on output {column}")
            continue

        # Time the first word, which a 10-word packet cannot send before its last word is in
        first_out = packet.delivered[column] - words + 1
        first_in = packet.in_cycle - words + 1
        delays.append((first_out - first_in) * CORE_PER_LINK)
    env.log.info("late error: %d of %d packets sent with tuser on the last word, first word in "
                 "to first word out %.1f to %.1f core cycles", len(delays), len(rows),
                 min(delays, default=0), max(delays, default=0))

    await env.check_statistics()
    end_check(env, "late error")
    env.finish()


# Assert both resets in mid-traffic and release them in the given order
async def both_resets(env, link_first, length):
    dut = env.dut
    ports = env.num_ports
    order = "link" if link_first else "core"
    start_load(env, 0.9, list(range(ports)), length)
    await env.cycles(length // 3)

    # Assert both resets between clock edges
    await Timer(env.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
    open_outputs = [port for port in range(ports) if env.eg_in_packet[port]]
    env.log.info("both resets, %s first: asserted at link cycle %d, outputs %s inside a packet",
                 order, env.cycle, open_outputs)
    await env.assert_resets(dut.core_rst_n, dut.link_rst_n)
    env.feeding = False
    for _ in range(32):
        await RisingEdge(dut.link_clk)
        if not int(dut.s_axis_tready.value) and not int(dut.m_axis_tvalid.value):
            break
    else:
        raise WatchdogError("ports still move words 32 link cycles into both resets")
    flush_links(env)

    # Drop the words of every egress packet that the resets cut
    # The link reset governs the egress ports, so no filler word ends these frames.
    for sink in env.sinks:
        sink.assert_reset(True)
        sink.assert_reset(False)
    for adapter in env.adapters:
        adapter.restart()

    # Offer packets while the resets hold, then release them in the given order
    env.feeding = True
    moved = 0

    async def watch_ports(cycles):
        nonlocal moved
        for _ in range(cycles):
            await RisingEdge(dut.link_clk)
            taken = int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
            sent = int(dut.m_axis_tvalid.value)
            credit = int(dut.m_credit_tvalid.value)
            if taken or sent or credit:
                moved += 1
    await watch_ports(env.rng.randrange(8, 40))
    first, second = (dut.link_rst_n, dut.core_rst_n) if link_first else (dut.core_rst_n,
                                                                         dut.link_rst_n)
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()
    first.value = 1
    await watch_ports(env.rng.randrange(8, 40))
    env.log.info("both resets, %s first: %d link cycles with a port valid or moving a word "
                 "before both ended", order, moved)
    if moved:
        env.error(f"{order} reset released first: ports were valid or moved words in {moved} "
                  f"link cycles before both resets ended")
    env.credit_open = True
    env.eg_in_packet = [False] * ports
    env.in_reset = False
    second.value = 1
    await env.wait_ready()

    # Expect every count to restart at zero and no frame ended by a filler word
    cut_before = env.scoreboard.cut_by_reset
    await env.drain(limit=4000)
    board = env.scoreboard
    env.log.info("both resets, %s first: %d packets lost, %d cut by a filler word, %d delivered "
                 "late so far", order, board.lost_to_reset, board.cut_by_reset, board.late)
    if board.cut_by_reset > cut_before:
        env.error(f"{board.cut_by_reset - cut_before} egress frames ended by a filler word after "
                  f"both resets with the {order} reset released first")
    end_check(env, f"both resets, {order} first")


@contain_test()
async def test_both_resets(dut):
    env = FabricEnv(dut, seed=2108, credit_delay=8, egress_ready=1.0, cycle_limit=40000)
    await env.start()
    length = knob("MCQ_CONTAIN_CYCLES", SHORT_CYCLES)

    # Run the order drawn from the seed, then the other one
    link_first = env.rng.random() < 0.5
    for order in (link_first, not link_first):
        await both_resets(env, order, length)
    env.finish()


@contain_test()
async def test_credit_violation_stats(dut):
    env = FabricEnv(dut, seed=2109, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    row = env.rng.randrange(ports)
    column = (row + 1) % ports
    adapter = env.adapters[row]

    # Hold the output and let the adapter overrun its crosspoint
    env.sinks[column].pause = True
    adapter.free[column][0] += 2 * XP_DEPTH
    packets = [env.new_packet(row, 1 << column, 0, MAX_BYTES) for _ in range(20)]
    fits = XP_DEPTH // packets[0].declared_words
    for packet in packets:
        env.offer(packet)
    await wait_for(env, lambda: all(packet.in_cycle is not None for packet in packets), 1000,
                   f"every packet into input {row}")
    for index, packet in enumerate(packets):
        if index >= fits - 2:
            packet.outcome = CREDIT_REFUSED
    await env.cycles(100)

    # Release the output and count what it sent
    env.sinks[column].pause = False
    await env.cycles(800)
    refused = sum(1 for packet in packets if column not in packet.delivered)
    env.log.info("credit violation: %d packets from input %d to output %d, %d refused", len(packets),
                 row, column, refused)

    # Expect every packet in IN_PKTS and each refusal in IN_CREDIT_VIOL
    counted = await env.read_reg(env.stats_address(row, "IN_PKTS", 0))
    violations = await env.read_reg(env.stats_address(row, "IN_CREDIT_VIOL"))
    env.log.info("credit violation: IN_PKTS %d, IN_CREDIT_VIOL %d", counted, violations)
    if counted != len(packets):
        env.error(f"IN_PKTS of input {row} reads {counted}, {len(packets)} packets passed the "
                  f"header check")
    if violations != refused:
        env.error(f"IN_CREDIT_VIOL of input {row} reads {violations}, {refused} packets refused")

    # Recover the row and run clean traffic through it
    await drain_row(env, row, commit=True, lost={(column, 0): refused})
    for out in range(ports):
        env.offer(env.new_packet(row, 1 << out, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await env.drain(limit=8000)
    end_check(env, "credit violation")
    env.finish()


# Timeout discard limit L of the specification (Head-of-line timeout), in core
# cycles past T x 1,024, and what each other discard of the column adds to it
TIMEOUT_LATE_LIMIT = 192
TIMEOUT_PER_DISCARD = 16

# Link cycles of the switch's share of the credit loop, the specification's
# budget for the ingress-to-write and free-to-sideband delays together
SWITCH_SHARE = 24

# Link cycles from a sideband word at the port to its count in the adapter model
MONITOR_SLACK = 4

# Least share of link cycles in which the saturated output must move a word
SATURATED = 0.99


@contain_test()
async def test_hol_timeout_saturated(dut):
    env = FabricEnv(dut, seed=2110, mode=MODE_TWO, region_sizes=[64, 64], credit_delay=0,
                    cycle_limit=400000)
    await env.start()
    ports = env.num_ports
    ticks = 2
    heads_per_row = knob("MCQ_TIMEOUT_HEADS", 3)
    column = env.rng.randrange(ports)
    loaders = env.rng.sample(range(ports), 2)
    waiting = [row for row in range(ports) if row not in loaders][:8]
    floor_core = (ticks - 1) * TICK
    allowance = (SWITCH_SHARE + MONITOR_SLACK) * CORE_PER_LINK
    await set_timeout(env, ticks)
    env.log.info("saturated timeout: HOL_TIMEOUT %d ticks, class 0 from inputs %s saturates "
                 "output %d, class 1 heads from inputs %s", ticks, loaders, column, waiting)

    # Saturate the output with class 0 from two inputs, 120% of its rate together
    start = env.cycle
    for row in loaders:
        env.attach(row, stream(env, env.rng, row, [column], "max", load=0.6, start=start))
    env.trace_egress.add(column)
    await env.cycles(300)

    # Send one class 1 head at a time from each waiting input, at random tick phases
    ages = []

    async def send_heads(row):
        for _ in range(heads_per_row):
            await env.cycles(env.rng.randrange(link_cycles(TICK)))
            packet = env.new_packet(row, 1 << column, 1,
                                    env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4))
            packet.discard[column] = (TIMEOUT, True)
            env.offer(packet)
            sizes = env.adapters[row].sizes[column][1]
            while packet.in_cycle is None or sizes:
                await RisingEdge(dut.link_clk)
            ages.append(((env.cycle - packet.in_cycle) * CORE_PER_LINK, packet.ident, row,
                         packet.in_cycle, env.cycle))
    began = env.cycle
    senders = [cocotb.start_soon(send_heads(row)) for row in waiting]
    for sender in senders:
        await sender
    ended = env.cycle

    # Expect the output busy with class 0 throughout
    moved = sum(1 for cycle in env.egress_cycles.get(column, []) if began <= cycle < ended)
    busy = moved / max(1, ended - began)
    env.log.info("saturated timeout: output %d moved a word in %d of %d link cycles (%.4f)",
                 column, moved, ended - began, busy)
    if busy < SATURATED:
        env.error(f"output {column} moved a word in only {busy:.4f} of the link cycles, so "
                  f"class 0 did not saturate it")

    # Check every head's age at its count against the floor and the limit
    # The limit grows by the other discards of the column counted back between
    # the head's timeout and its own count.
    late = []
    for age, ident, row, arrived, returned in ages:
        due = arrived + link_cycles(ticks * TICK) - SWITCH_SHARE - MONITOR_SLACK
        others = sum(1 for other in ages if other[1] != ident and due <= other[4] <= returned)
        limit_core = ticks * TICK + TIMEOUT_LATE_LIMIT + TIMEOUT_PER_DISCARD * others
        late.append(age - ticks * TICK)
        if age > limit_core + allowance:
            env.error(f"class 1 head {ident} from input {row} returned its count {age:.0f} core "
                      f"cycles after its last word, limit {limit_core} with {others} other "
                      f"discards, plus {allowance:.0f}")
        if age < floor_core:
            env.error(f"class 1 head {ident} from input {row} returned its count {age:.0f} core "
                      f"cycles after its last word, below the floor of {floor_core}")

    env.log.info("saturated timeout: %d heads discarded, count back %.0f to %.0f core cycles "
                 "after T x 1,024 from the last word in, L %d plus %d per other discard, plus "
                 "%.0f for the credit path", len(ages), min(late), max(late), TIMEOUT_LATE_LIMIT,
                 TIMEOUT_PER_DISCARD, allowance)

    # Stop the class 0 load and check the counters
    flush_queues(env, loaders)
    await env.drain(limit=20000)
    await set_timeout(env, 0)
    end_check(env, "saturated timeout")
    env.finish()


@contain_test()
async def test_multicast_disabled_output(dut):
    env = FabricEnv(dut, seed=2112, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    column = env.rng.randrange(ports)
    length = knob("MCQ_CONTAIN_CYCLES", SHORT_CYCLES)

    # Disable one output with the switch idle
    enables = everyone(env) & ~(1 << column)
    await env.write_reg(regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    await env.cycles(ENABLE_RACE + 16)
    env.trace_egress.add(column)

    # Mix multicast with and without the disabled output, and unicast to the others
    others = [out for out in range(ports) if out != column]
    with_column = [mask | (1 << column) for mask in sparse_masks(env.rng, ports, 6)]
    with_column.append(everyone(env))
    without = [mask & ~(1 << column) for mask in sparse_masks(env.rng, ports, 6, (3, 4))]
    without = [mask for mask in without if mask & (mask - 1)]
    masks = with_column + without + [1 << out for out in others]
    start = env.cycle
    for src in range(ports):
        env.attach(src, stream(env, env.rng, src, None, "random", load=0.3, start=start,
                               stop=start + length, masks=masks))
    env.log.info("disabled multicast: output %d disabled, %d masks name it, %d multicast and "
                 "%d unicast masks do not", column, len(with_column), len(without), len(others))
    while env.cycle < start + length:
        await env.cycles(length // 4)
        env.log.info("disabled multicast: link cycle %d of %d, %d packets sent",
                     env.cycle - start, length, env.scoreboard.sent)
    await env.drain(limit=10000)

    # Expect no copy of a packet naming the disabled output anywhere
    marked = [packet for packet in env.scoreboard.packets.values()
              if (packet.mask >> column) & 1 and packet.sent_cycle is not None]
    delivered = [packet.ident for packet in marked if packet.delivered]
    if delivered:
        env.error(f"packets {delivered[:8]} naming disabled output {column} were delivered at "
                  f"some output of their mask")
    moved = env.egress_cycles.get(column, [])
    if moved:
        env.error(f"disabled output {column} moved {len(moved)} words, first at link cycle "
                  f"{moved[0]}")
    for packet in marked:
        if packet.outcome != DROP_MARKED:
            env.error(f"packet {packet.ident} with mask {packet.mask:#x} predicted {packet.outcome}")

    # Read the marked counters of every row and column
    in_marked = [sum(1 for packet in marked if packet.src == row) for row in range(ports)]
    out_marked = [sum(1 for packet in marked if (packet.mask >> out) & 1) for out in range(ports)]
    for port in range(ports):
        rows = await env.read_reg(env.stats_address(port, "IN_MARKED"))
        columns = await env.read_reg(env.stats_address(port, "OUT_DISC_MARKED"))
        env.log.info("disabled multicast: port %d IN_MARKED %d (expected %d), OUT_DISC_MARKED %d "
                     "(expected %d)", port, rows, in_marked[port], columns, out_marked[port])
        if rows != in_marked[port]:
            env.error(f"IN_MARKED of input {port} reads {rows}, expected {in_marked[port]}")
        if columns != out_marked[port]:
            env.error(f"OUT_DISC_MARKED of column {port} reads {columns}, "
                      f"expected {out_marked[port]}")
    copies = sum(len(packet.delivered) for packet in env.scoreboard.packets.values())
    env.log.info("disabled multicast: %d packets marked, %d copies discarded, %d copies of other "
                 "packets delivered", len(marked), sum(out_marked), copies)
    if not marked or not copies:
        env.error("disabled multicast: the traffic did not mix marked and delivered packets")

    # Re-enable the output and expect the same masks delivered whole
    await env.write_reg(regs.REG_OUT_ENABLE, everyone(env))
    env.model.out_enable = everyone(env)
    await env.cycles(ENABLE_RACE + 16)
    again = [env.new_packet(src, mask, 0, env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4))
             for src in range(ports) for mask in with_column[:2]]
    for packet in again:
        env.offer(packet)
    await env.drain(limit=8000)
    for packet in again:
        if set(packet.delivered) != set(packet.outputs(ports)):
            env.error(f"packet {packet.ident} with mask {packet.mask:#x} reached outputs "
                      f"{sorted(packet.delivered)} after the output was enabled again")
    end_check(env, "disabled multicast")
    env.finish()


class CoreCycles:
    """Core cycle count, and the count at the last release of the core reset."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        self.released = None
        self.in_reset = False
        cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.dut.core_clk)
        while True:
            await edge
            self.count += 1
            if not int(self.dut.core_rst_n.value):
                self.in_reset = True
            elif self.in_reset:
                self.in_reset = False
                self.released = self.count

    async def until(self, cycle):
        while self.count < cycle:
            await RisingEdge(self.dut.core_clk)

    def next_tick(self, margin):
        """Core cycle of the first tick at least `margin` cycles ahead, counted from the release."""
        ticks = (self.count + margin - self.released + TICK - 1) // TICK
        return self.released + ticks * TICK


class ColumnDepartures:
    """Credit tap that stamps every count advance of one column with the core cycle."""

    def __init__(self, env, column, clock):
        self.env = env
        self.column = column
        self.clock = clock
        self.last = {}
        self.events = []

    def __call__(self, port, word, cycle):
        adapter = self.env.adapters[port]
        fields = decode_credit(word)
        if adapter.accepts(fields):
            slots = group_slots(adapter.mode, fields["group"])
            for (col, cls), count in zip(slots, fields["counts"]):
                if col != self.column or cls >= adapter.classes:
                    continue
                was = self.last.get((port, cls))
                if was is not None and count != was:
                    self.events.append((self.clock.count, port, cls, (count - was) % COUNT_MOD))
                self.last[(port, cls)] = count
        return word

    def since(self, cycle):
        return [event for event in self.events if event[0] >= cycle]


# Core cycles from a discard to its count at the credit port: the switch share of
# the credit loop, two sweeps of the four-class groups and the monitor's own delay
def count_latency(ports):
    return int((SWITCH_SHARE + 2 * ports + MONITOR_SLACK) * CORE_PER_LINK) + 1


# Core cycles between a tick and the heads that time out at the next one, past
# the end of the core reset as the switch sees it
HEAD_DELAY = 32

# Commit points after the tick of the timeouts, in core cycles
COMMIT_OFFSETS = (-8, 2, 6, 10, 14, 24)


@contain_test()
async def test_hol_timeout_commit_zero(dut):
    env = FabricEnv(dut, seed=2113, mode=MODE_FOUR, credit_delay=8, cycle_limit=60000)
    clock = CoreCycles(dut)
    await env.start()
    ports = env.num_ports
    column = env.rng.randrange(ports)
    loader = (column + 1) % ports
    watch = ColumnDepartures(env, column, clock)
    env.credit_tap = watch
    latency = count_latency(ports)
    sink = env.sinks[column]
    stood = 0
    env.log.info("commit zero: output %d held, row %d stalls it, reset released at core cycle %d, "
                 "count latency up to %d core cycles", column, loader, clock.released, latency)

    for offset in COMMIT_OFFSETS:
        await set_timeout(env, 1)
        counted = await env.read_reg(env.stats_address(column, "OUT_DISC_TIMEOUT"))

        # Stall the output inside a packet of the loader
        sink.pause = True
        stall = [env.new_packet(loader, 1 << column, 0, MAX_BYTES) for _ in range(2)]
        for packet in stall:
            env.offer(packet)
        await wait_for(env, lambda: all(packet.in_cycle is not None for packet in stall), 500,
                       f"stalling packets into input {loader}")
        await env.cycles(40)

        # Put a one-word head and one packet behind it in every other crosspoint and class
        tick = clock.next_tick(64)
        await clock.until(tick + HEAD_DELAY)
        heads, behind = [], []
        for row in range(ports):
            for cls in range(D["CLASSES"]):
                if (row, cls) == (loader, 0):
                    continue
                head = env.new_packet(row, 1 << column, cls, MIN_BYTES)
                head.discard[column] = (TIMEOUT, False)
                heads.append(head)
                behind.append(env.new_packet(row, 1 << column, cls, MIN_BYTES))
        for packet in heads + behind:
            env.offer(packet)
        await wait_for(env, lambda: all(packet.in_cycle is not None for packet in heads + behind),
                       300, f"heads to output {column}")
        if clock.count > tick + TICK - 64:
            env.error(f"commit zero: heads still arriving {clock.count - tick} core cycles "
                      f"after the tick, too late for the next one")

        # Commit 0 close to the tick at which every head times out
        await env.write_reg(regs.REG_HOL_TIMEOUT, 0)
        due = tick + TICK
        await clock.until(due + offset - 1)
        began = clock.count
        await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        committed = clock.count + 1
        read_after = await env.read_reg(env.stats_address(column, "OUT_DISC_TIMEOUT"))
        await env.cycles(link_cycles(3 * TICK))

        # Expect no count after the second cycle past the commit and its latency
        events = watch.since(began - TICK // 2)
        discards = sum(event[3] for event in events)
        late = [event for event in events if event[0] > committed + 2 + latency]
        first = min((event[0] for event in events), default=None)
        last = max((event[0] for event in events), default=None)
        env.log.info("commit zero: commit done %d core cycles after the tick, %d of %d heads "
                     "discarded, counts at %s to %s core cycles from the commit, "
                     "OUT_DISC_TIMEOUT %d just after it", committed - due, discards, len(heads),
                     None if first is None else first - committed,
                     None if last is None else last - committed, read_after - counted)
        if late:
            env.error(f"commit zero: {len(late)} counts of column {column} arrived more than "
                      f"{2 + latency} core cycles after the commit of 0, first at "
                      f"{late[0][0] - committed} (row {late[0][1]} class {late[0][2]})")
        if 0 < discards < len(heads):
            stood += 1

        # Release the output and expect every head not discarded and every packet behind sent
        sink.pause = False
        await env.drain(limit=6000, statistics=False)
        lost = [packet for packet in heads if column not in packet.delivered]
        for packet in lost:
            packet.discard[column] = (TIMEOUT, True)
        total = (await env.read_reg(env.stats_address(column, "OUT_DISC_TIMEOUT")) - counted) \
            % (1 << 32)
        env.log.info("commit zero: offset %d, %d heads discarded, %d sent after the release, "
                     "OUT_DISC_TIMEOUT advanced by %d", offset, len(lost), len(heads) - len(lost),
                     total)
        if len(lost) != discards:
            env.error(f"commit zero: {len(lost)} heads never sent but {discards} counts returned "
                      f"while the output was held")
        if total != len(lost):
            env.error(f"commit zero: OUT_DISC_TIMEOUT of column {column} advanced by {total}, "
                      f"{len(lost)} heads were discarded")
        if (read_after - counted) % (1 << 32) > total:
            env.error("commit zero: OUT_DISC_TIMEOUT went down after the commit")

    # Expect at least one commit to have met standing requests
    env.log.info("commit zero: %d of %d commits met heads still waiting for their discard",
                 stood, len(COMMIT_OFFSETS))
    if not stood:
        env.error("commit zero: no commit met a standing timeout request, the case was not run")
    await env.check_statistics()
    end_check(env, "commit zero")
    env.finish()
