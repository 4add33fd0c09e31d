"""Directed tests of the design review cases."""

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from adapter import decode_credit, group_count, group_slots
from crc16 import crc16
from contain import (ENABLE_RACE, HeldSink, classify_disable, column_outstanding, everyone,
                     settle_held_output, write_enable)
from fabric_env import FabricEnv
from mcq_defs import D, MAX_BYTES, MODE_FOUR, MODE_ONE
from mcq_regs import regs
from model import CHECKED_W, CRC_BITS, CRC_LSB, DELIVER, DROP_PROTOCOL, header_value
from test_drain import repartition_under_load
from stats_model import DISABLED
from traffic import random_length, stream

# The descriptor double-bit error is covered by the crosspoint unit test, because
# the crosspoint RAMs cannot be reached from the top-level testbench.

HEADER_BITS = (1 << (CRC_LSB + D["HDR_CRC_W"])) - 1
RSVD_LSB = D["HDR_PLANE_LSB"]
PROTOCOL = regs.INT_PROTOCOL
ALL_CAUSES = regs.INT_MASK
DRAIN_LIMIT = 2000
STUCK_BYTES = 256


def rewrite_header(word, mask, cls, length, reserved=0, fresh_crc=False):
    """First word with new header fields, with the old CRC unless told otherwise."""
    checked = header_value(mask, length, cls) | (reserved << RSVD_LSB)
    crc = crc16(checked, CHECKED_W) if fresh_crc else (word >> CRC_LSB) & CRC_BITS
    return (word & ~HEADER_BITS) | checked | (crc << CRC_LSB)


def crc_matches(word):
    return crc16(word & ((1 << CHECKED_W) - 1), CHECKED_W) == (word >> CRC_LSB) & CRC_BITS


def send_charged(env, packet):
    """Charge a packet in its adapter, then put words on the link that the switch drops."""
    adapter = env.adapters[packet.src]
    adapter.charge(packet, env.model.charge(packet))
    packet.outcome = DROP_PROTOCOL
    packet.sent_cycle = env.cycle
    env.scoreboard.expect(packet)
    env.inflight[packet.src].append(packet)
    env.sources[packet.src].send_nowait(AxiStreamFrame(tdata=list(packet.words),
                                                       tuser=list(packet.tuser)))


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            env.error(f"{what} not seen within {limit} link cycles")
            return False
        await RisingEdge(env.dut.link_clk)
    return True


async def core_cycles(env, count):
    for _ in range(count):
        await RisingEdge(env.dut.core_clk)


async def read_status(env):
    return await env.read_reg(regs.REG_INT_STATUS)


class CountWatch:
    """Credit tap that reports any count of one row that leaves its expected value."""

    def __init__(self, env, row, expected):
        self.env = env
        self.row = row
        self.expected = dict(expected)
        self.words = 0
        self.moved = []
        self.seen = set()

    def __call__(self, port, word, cycle):
        adapter = self.env.adapters[port]
        fields = decode_credit(word)
        if port != self.row or not adapter.accepts(fields):
            return word
        self.words += 1
        for slot, count in zip(group_slots(adapter.mode, fields["group"]), fields["counts"]):
            want = self.expected.get(slot)
            if want is not None and count != want and slot not in self.seen:
                self.seen.add(slot)
                self.moved.append((slot, count, want, cycle))
        return word


class FieldCheck:
    """Credit tap that checks the mode, epoch, reserved bits, group and CRC of every word."""

    def __init__(self, env, mode, epoch):
        self.env = env
        self.mode = mode
        self.epoch = epoch
        self.groups = group_count(mode, env.num_ports)
        self.words = [0] * env.num_ports
        self.bad = 0

    def __call__(self, port, word, cycle):
        self.words[port] += 1
        fields = decode_credit(word)
        faults = []
        if not fields["crc_ok"]:
            faults.append("CRC")
        if fields["mode"] != self.mode:
            faults.append(f"mode {fields['mode']}")
        if fields["epoch"] != self.epoch:
            faults.append(f"epoch {fields['epoch']}")
        if fields["reserved"]:
            faults.append(f"reserved {fields['reserved']:#04x}")
        if fields["group"] >= self.groups:
            faults.append(f"group {fields['group']} of {self.groups}")
        if faults:
            self.bad += 1
            self.env.error(f"credit port {port}: word {word:#018x} has wrong {', '.join(faults)}")
        return word


@cocotb.test()
async def test_header_crc_corruption(dut):
    env = FabricEnv(dut, seed=1601, credit_delay=8, cycle_limit=60000)
    await env.start()
    ports = env.num_ports
    out = 5 % ports
    moved = (out + 2) % ports
    extra = (out + 1) % ports
    charged = 1 << out
    cases = [
        ("mask moved", (charged, 0, MAX_BYTES), (1 << moved, 0, MAX_BYTES)),
        ("mask bit added", (charged, 0, MAX_BYTES), (charged | 1 << extra, 0, MAX_BYTES)),
        ("class flipped", (charged, 0, MAX_BYTES), (charged, 1, MAX_BYTES)),
        ("length shortened", (charged, 0, MAX_BYTES), (charged, 0, MAX_BYTES - 32)),
        ("length lengthened", (charged, 0, 96), (charged, 0, 128)),
    ]
    enabled = 0

    for index, (name, sent, wire) in enumerate(cases):
        src = (3 + index) % ports
        other = (src + 1) % ports
        adapter = env.adapters[src]

        # Clear the causes and check irq is low
        await env.write_reg(regs.REG_INT_STATUS, ALL_CAUSES)
        status = await read_status(env)
        if status & PROTOCOL:
            env.error(f"case {name}: PROTOCOL cause still set after clear ({status:#04x})")
        if int(dut.irq.value):
            env.error(f"case {name}: irq high with every cause cleared")

        # Charge the packet and corrupt its header on the link
        packet = env.new_packet(src, *sent)
        packet.words[0] = rewrite_header(packet.words[0], *wire)
        if crc_matches(packet.words[0]):
            env.error(f"case {name}: corrupted header still has a good CRC")
        expected = {(col, 0): adapter.saved[col][0] for col in range(ports)}
        env.log.info("header CRC: case %s, input %d, charged mask %#x length %d, "
                     "sent mask %#x class %d length %d", name, src, sent[0], sent[2],
                     wire[0], wire[1], wire[2])
        send_charged(env, packet)

        # Watch every count of the row while the packet passes
        await wait_for(env, lambda: packet.in_cycle is not None, 200, f"case {name}: tlast")
        watch = CountWatch(env, src, expected)
        env.credit_tap = watch
        await env.cycles(200)
        env.credit_tap = None
        if watch.words == 0:
            env.error(f"case {name}: no credit word from row {src} to check")
        for (col, cls), count, want, cycle in watch.moved:
            env.error(f"case {name}: count of row {src} column {col} moved to {count} "
                      f"at link cycle {cycle}, expected {want}")
        env.log.info("header CRC: case %s, %d credit words checked, %d moved counts",
                     name, watch.words, len(watch.moved))

        # Check the cause and irq against the enable
        status = await read_status(env)
        await core_cycles(env, 4)
        irq = int(dut.irq.value)
        env.log.info("header CRC: case %s, INT_STATUS %#04x, INT_ENABLE %#04x, irq %d",
                     name, status, enabled, irq)
        if not status & PROTOCOL:
            env.error(f"case {name}: PROTOCOL cause not set ({status:#04x})")
        if irq != bool(status & enabled):
            env.error(f"case {name}: irq {irq} with INT_STATUS {status:#04x} and "
                      f"INT_ENABLE {enabled:#04x}")

        # Enable the cause on the first case and expect irq to rise
        if not enabled:
            enabled = PROTOCOL
            await env.write_reg(regs.REG_INT_ENABLE, enabled)
            await core_cycles(env, 4)
            if not int(dut.irq.value):
                env.error(f"case {name}: irq low after enabling a set PROTOCOL cause")

        # Clear the cause and expect irq to fall
        await env.write_reg(regs.REG_INT_STATUS, PROTOCOL)
        await core_cycles(env, 4)
        if int(dut.irq.value):
            env.error(f"case {name}: irq high after the PROTOCOL cause was cleared")

        # Check the adapter is out of step by exactly this packet
        words = packet.declared_words
        for col in range(ports):
            hit = (sent[0] >> col) & 1
            want_free = adapter.region_sizes[0] - (words if hit else 0)
            want_queue = [words] if hit else []
            if adapter.free[col][0] != want_free or list(adapter.sizes[col][0]) != want_queue:
                env.error(f"case {name}: adapter {src} column {col} has free "
                          f"{adapter.free[col][0]} and sizes {list(adapter.sizes[col][0])}, "
                          f"expected {want_free} and {want_queue}")

        # Return the lost charge by hand
        # The test undoes the charge that the switch never returns instead of running
        # a row drain and an adapter reset, to keep each case short.
        for col in packet.outputs(ports):
            if adapter.sizes[col][0]:
                adapter.sizes[col][0].pop()
                adapter.free[col][0] += words

        # Send good packets after it on this row and another
        env.offer(env.new_packet(other, charged, 0, MAX_BYTES))
        env.offer(env.new_packet(other, wire[0] & ((1 << ports) - 1), 0, MAX_BYTES))
        spare = [col for col in range(ports) if not ((sent[0] | wire[0]) >> col) & 1]
        env.offer(env.new_packet(src, 1 << spare[0], 0, 160))

        # Send the same fields with a fresh CRC as a control
        control = env.new_packet(src, wire[0], wire[1], wire[2])
        outcome = env.model.predict(control)
        env.log.info("header CRC: case %s, control with a good CRC expects %s", name, outcome)
        env.offer(control)
        await env.drain(limit=4000)
        status = await read_status(env)
        if bool(status & PROTOCOL) != (outcome == DROP_PROTOCOL):
            env.error(f"case {name}: PROTOCOL cause {status & PROTOCOL} after good packets "
                      f"and a control that expects {outcome}")

    # Send reserved header bits under a good CRC
    src = 3 % ports
    packet = env.new_packet(src, charged, 0, 160)
    packet.words[0] = rewrite_header(packet.words[0], charged, 0, 160, reserved=0x2A5,
                                     fresh_crc=True)
    await env.write_reg(regs.REG_INT_STATUS, ALL_CAUSES)
    env.log.info("header CRC: reserved bits set under a good CRC, expect delivery")
    env.offer(packet)
    await env.drain(limit=4000)
    if packet.outcome != DELIVER or out not in packet.delivered:
        env.error("packet with reserved header bits and a good CRC not delivered")
    status = await read_status(env)
    if status & PROTOCOL:
        env.error(f"reserved header bits raised the PROTOCOL cause ({status:#04x})")
    env.finish()


@cocotb.test()
async def test_core_reset_mid_packet(dut):
    env = FabricEnv(dut, seed=1605, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    row = 3 % ports
    out = 5 % ports

    # Advance every count before the reset
    for src in range(ports):
        for col in range(ports):
            for _ in range(3):
                env.offer(env.new_packet(src, 1 << col, 0, random_length(env.rng, "random")))
    await env.drain(limit=8000)
    env.log.info("core reset mid-packet: row %d counts before reset %s", row,
                 [env.adapters[row].saved[col][0] for col in range(ports)])

    # Start a 10-word packet and count its accepted words
    old = env.new_packet(row, 1 << out, 0, MAX_BYTES)
    source = env.sources[row]
    source.send_nowait(AxiStreamFrame(tdata=list(old.words), tuser=list(old.tuser)))
    taken = 0
    start = env.cycle
    while taken < 4:
        await RisingEdge(dut.link_clk)
        accepted = int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
        taken += (accepted >> row) & 1
        if env.cycle - start > 100:
            env.error(f"input {row} took only {taken} words of the old packet")
            break

    # Reset the core and flush the adapter's link once the reset takes effect
    env.log.info("core reset mid-packet: asserted at link cycle %d after %d of %d words",
                 env.cycle, taken, old.declared_words)
    await env.assert_resets(dut.core_rst_n)
    source.assert_reset(True)
    source.clear()
    source.assert_reset(False)
    env.feeding = False
    env.inflight[row].clear()
    env.in_packet[row] = False
    env.in_words[row] = 0
    env.scoreboard.core_reset()
    for adapter in env.adapters:
        adapter.restart()
    env.log.info("core reset mid-packet: in effect at link cycle %d", env.cycle)
    await wait_for(env, lambda: not (int(dut.s_axis_tready.value) >> row) & 1, 32,
                   f"input {row} tready low in the core reset")

    # Offer the new packet while the reset holds
    # The first word waits on the link with tvalid high, so a port that takes a
    # word during the reset shows here.
    fresh = env.new_packet(row, 1 << out, 0, MAX_BYTES)
    env.offer(fresh)
    env.feeding = True
    hold = env.rng.randrange(8, 40)
    for _ in range(hold):
        await RisingEdge(dut.link_clk)
        accepted = int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
        if accepted:
            env.error(f"ingress accepted a word on ports {accepted:#x} during the core reset")

    # Release the reset and watch the counts restart
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()
    zeros = {(col, 0): 0 for col in range(ports)}
    watches = [CountWatch(env, port, zeros) for port in range(ports)]

    def tap(port, word, cycle):
        return watches[port](port, word, cycle)
    env.credit_tap = tap
    env.credit_open = True
    env.eg_in_packet = [False] * ports
    env.in_reset = False
    await RisingEdge(dut.core_clk)
    dut.core_rst_n.value = 1
    env.log.info("core reset mid-packet: released after %d more link cycles, packet %d waiting",
                 hold, fresh.ident)
    await env.wait_ready()

    # Expect the new packet whole and its count at 1
    seen = await wait_for(env, lambda: out in fresh.delivered, 2000,
                          f"packet {fresh.ident} at output {out}")
    if seen:
        env.log.info("core reset mid-packet: packet %d delivered at link cycle %d",
                     fresh.ident, fresh.delivered[out])
    await wait_for(env, lambda: env.adapters[row].saved[out][0] == 1, 500,
                   f"count 1 for row {row} column {out}")
    env.credit_tap = None
    for port, watch in enumerate(watches):
        if watch.words == 0:
            env.error(f"no credit word from row {port} after the reset")
        for (col, cls), count, want, cycle in watch.moved:
            if (port, col) == (row, out) and count == 1:
                continue
            env.error(f"row {port} column {col}: count {count} after the reset, expected 0")
    env.log.info("core reset mid-packet: %d credit words checked after the reset",
                 sum(watch.words for watch in watches))

    # Send more packets on the row
    for col in range(ports):
        env.offer(env.new_packet(row, 1 << col, 0, random_length(env.rng, "random")))
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_credit_word_fields(dut):
    env = FabricEnv(dut, seed=1606, credit_delay=8, egress_ready=0.8, cycle_limit=20000)

    # Check the decoder against the worked example
    example = decode_credit(0x93DA_00C5_01C8_0025)
    if example != {"counts": [37, 0, 200, 1], "group": 5, "mode": MODE_FOUR, "epoch": 1,
                   "reserved": 0, "crc_ok": True}:
        env.error(f"credit decoder gives {example} for the worked example")

    # Check every word under random traffic
    check = FieldCheck(env, MODE_ONE, 0)
    env.credit_tap = check
    await env.start()
    everyone = list(range(env.num_ports))
    start = env.cycle
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.9,
                               start=start, stop=start + 3000))
    env.log.info("credit fields: random traffic for 3000 link cycles, %d group(s) per row",
                 check.groups)
    await env.drain(limit=10000)
    ignored = sum(adapter.words_ignored for adapter in env.adapters)
    env.log.info("credit fields: %s words checked per row, %d wrong, %d ignored by adapters",
                 check.words, check.bad, ignored)
    for port, count in enumerate(check.words):
        if count == 0:
            env.error(f"no credit word from row {port}")
    if ignored:
        env.error(f"adapters ignored {ignored} credit words")
    env.finish()


@cocotb.test()
async def test_stuck_output_drain(dut):
    env = FabricEnv(dut, seed=1602, credit_delay=8, cycle_limit=40000)
    await env.start()
    ports = env.num_ports
    row = 3 % ports
    out = 5 % ports

    # Let the output take a few words and then hold it with four packets queued
    # The packets are 8 words long, so with 1 to 4 words moved the 16-word egress
    # FIFO and its output register fill inside the third packet, which is then in
    # progress at the column.
    sink = env.sinks[out]
    sink.pause = True
    stuck = [env.new_packet(row, 1 << out, 0, STUCK_BYTES) for _ in range(4)]
    for packet in stuck:
        env.offer(packet)
    await wait_for(env, lambda: all(packet.in_cycle is not None for packet in stuck), 500,
                   f"four packets into input {row}")
    await wait_for(env, lambda: (int(dut.m_axis_tvalid.value) >> out) & 1, 200,
                   f"egress tvalid on output {out}")
    env.sinks[out] = HeldSink()
    sink.pause = False
    await wait_for(env, lambda: env.eg_words[out] > 0, 20, f"first word on output {out}")
    sink.pause = True
    await env.cycles(100)
    env.log.info("stuck output: output %d held after %d words, input %d packets accepted",
                 out, env.eg_words[out], row)

    # Disable the output with its egress stuck
    enables = everyone(env) & ~(1 << out)
    before, after = await write_enable(env, regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    classify_disable(env, out, before, after)

    # Expect every count back while tready is still low
    adapter = env.adapters[row]
    freed = await wait_for(env, lambda: column_outstanding(env, out) == 0, DRAIN_LIMIT,
                           f"counts of column {out} with the egress stuck")
    assert freed, f"column {out} kept its packets {DRAIN_LIMIT} link cycles after the disable"
    env.log.info("stuck output: count of row %d column %d at %d", row, out,
                 adapter.saved[out][0])

    # Release the output and read what it ends with
    sink.pause = False
    await env.cycles(200)
    whole, ended = settle_held_output(env, out, sink, DISABLED)
    env.sinks[out] = sink
    env.log.info("stuck output: output %d sent %d whole packets and %d ended by a filler word",
                 out, whole, ended)
    if ended != 1:
        env.error(f"output {out} ended {ended} packets with a filler word, expected the open one")

    # Enable the output again and send to it and another
    await env.write_reg(regs.REG_OUT_ENABLE, everyone(env))
    env.model.out_enable = everyone(env)
    await env.cycles(ENABLE_RACE + 16)
    env.offer(env.new_packet(row, 1 << out, 0, MAX_BYTES))
    env.offer(env.new_packet(row, 1 << ((out + 1) % ports), 0, MAX_BYTES))
    await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_repartition_drain(dut):
    await repartition_under_load(dut, 1604)
