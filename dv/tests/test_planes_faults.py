"""Faults, multicast and commits on a sprayed fabric."""

import cocotb

from contain import ENABLE_RACE, classify_disable, write_enable
from latency import set_columns
from mcq_defs import D, MODE_FOUR
from mcq_regs import regs
from planes import PLANES, PlaneFabric, knob, stamp_header

CUT_THRESHOLD = 2
LANE_W = D["LANE_W"]
FAULT_TIMEOUT = 1500

# Link cycles around a commit in which no packet is sent with a wrong plane
COMMIT_MARGIN = 64


def on_planes(count):
    """Register a test only in the build of `count` planes, to keep the suite short."""
    def register(function):
        return cocotb.test()(function) if PLANES == count else function
    return register


def fault_cycles():
    return knob("MCQ_PLANE_FAULT_CYCLES", 2400)


async def loaded_fabric(dut, seed, cut_through, load=0.9, mode=None, multicast=0.0,
                        sources=None, destinations=None):
    """A fabric with every column in one mode and uniform load on every input."""
    length = fault_cycles()
    kwargs = {"mode": mode} if mode is not None else {}
    fabric = PlaneFabric(dut, seed=seed, cycle_limit=length + 40000, timeout=FAULT_TIMEOUT,
                         **kwargs)
    await fabric.start()
    if cut_through:
        for plane in fabric.plane:
            await set_columns(plane, CUT_THRESHOLD)
    start = fabric.cycle
    classes = 4 if mode == MODE_FOUR else 1
    everyone = list(range(fabric.num_ports))
    for src in everyone if sources is None else sources:
        fabric.attach(src, fabric.stream(src, destinations(src) if destinations else everyone,
                                         load, start, start + length, classes=classes,
                                         multicast=multicast))
    fabric.log.info("load %.2f of %d x line rate on every input for %d link cycles, columns "
                    "in %s", load, PLANES, length,
                    "cut-through" if cut_through else "store-and-forward")
    return fabric, start, length


async def wait_until(fabric, cycle, name):
    while fabric.cycle < cycle:
        await fabric.cycles(min(500, cycle - fabric.cycle))
        fabric.log.info("%s: link cycle %d, %d packets sent", name, fabric.cycle,
                        len(fabric.sent))


def mode_name(cut_through):
    return "cut-through" if cut_through else "store-and-forward"


async def output_disabled(dut, seed, cut_through):
    fabric, start, length = await loaded_fabric(dut, seed, cut_through)
    name = f"output disabled, {mode_name(cut_through)}"
    await wait_until(fabric, start + length // 3, name)

    # Disable one output on one plane under load
    plane = fabric.plane[fabric.rng.randrange(PLANES)]
    column = fabric.rng.randrange(fabric.num_ports)
    enables = ((1 << fabric.num_ports) - 1) & ~(1 << column)
    before, after = await write_enable(plane, regs.REG_OUT_ENABLE, enables)
    plane.model.out_enable = enables
    fabric.log.info("%s: output %d of plane %d disabled at link cycles %d to %d", name, column,
                    plane.index, before, after)
    await fabric.cycles(ENABLE_RACE + 16)
    kept, raced = classify_disable(plane, column, before, after)
    fabric.log.info("%s: %d packets written before the disable, %d raced it", name, kept, raced)
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    lost = fabric.losses[(plane.index, column)]
    fabric.log.info("%s: %d copies lost at output %d of plane %d, %d reorder timeouts", name,
                    lost, column, plane.index, result.timeouts)
    if not lost:
        fabric.error(f"{name}: no packet was lost at the disabled output")
    assert not fabric.errors, fabric.errors[0]


async def input_link_lost(dut, seed, cut_through):
    fabric, start, length = await loaded_fabric(dut, seed, cut_through)
    name = f"input link lost, {mode_name(cut_through)}"
    plane = fabric.plane[fabric.rng.randrange(PLANES)]
    row = fabric.rng.randrange(fabric.num_ports)
    window = (start + length // 3, start + 2 * length // 3)
    broken = []

    # Break every packet that the row sends on the plane inside the window
    def lose_link(packet, index):
        if index != plane.index or not window[0] <= fabric.cycle < window[1]:
            return
        if packet.declared_words < 3:
            return
        packet.gap_after = fabric.rng.randrange(1, packet.declared_words - 1)
        packet.gap_cycles = fabric.rng.randrange(1, 6)
        packet.cut_either = cut_through
        broken.append(packet)

    fabric.sprayers[row].on_send = lose_link
    fabric.log.info("%s: input %d of plane %d loses its link inside every packet from link "
                    "cycle %d to %d", name, row, plane.index, *window)
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    delivered = sum(1 for packet in broken if packet.delivered)
    fabric.log.info("%s: %d packets broken, %d of them delivered errored, %d skipped at once "
                    "and %d holes closed by %d reorder timeouts", name, len(broken), delivered,
                    result.skipped, result.holes, result.timeouts)
    if not broken:
        fabric.error(f"{name}: no packet was broken")
    if not cut_through and delivered:
        fabric.error(f"{name}: {delivered} broken packets left store-and-forward columns")
    assert not fabric.errors, fabric.errors[0]


@on_planes(4)
async def test_planes_output_disabled_cut_through(dut):
    await output_disabled(dut, 3511, True)


@on_planes(4)
async def test_planes_output_disabled_store_forward(dut):
    await output_disabled(dut, 3512, False)


@on_planes(4)
async def test_planes_link_lost_cut_through(dut):
    await input_link_lost(dut, 3513, True)


@on_planes(4)
async def test_planes_link_lost_store_forward(dut):
    await input_link_lost(dut, 3514, False)


@on_planes(2)
async def test_planes_wrong_plane(dut):
    """One input sends headers of the wrong plane while every row runs at full load."""
    fabric, start, length = await loaded_fabric(dut, 3515, False, load=1.0)
    name = "wrong plane"
    row = fabric.rng.randrange(fabric.num_ports)
    wrong = []

    def mislabel(packet, index):
        if fabric.rng.random() < 0.2:
            stamp_header(packet, index, packet.seq, (index + 1) % PLANES)
            wrong.append(packet)

    fabric.sprayers[row].on_send = mislabel
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    fabric.log.info("%s: %d headers of input %d named the wrong plane, %d counted in IN_PLANE, "
                    "%d holes closed", name, len(wrong), row,
                    sum(plane.plane_drops[row] for plane in fabric.plane), result.holes)
    if not wrong or any(packet.delivered for packet in wrong):
        fabric.error(f"{name}: {len(wrong)} headers of the wrong plane, "
                     f"{sum(1 for packet in wrong if packet.delivered)} delivered")
    assert not fabric.errors, fabric.errors[0]


async def arm_word_zero(fabric, plane, row, column, lane):
    """Arm a double error in a data lane of the next word 0 written to one crosspoint."""
    plane.held.add(row)
    while plane.inflight[row] or not plane.sources[row].idle():
        await fabric.cycles(1)
    await fabric.cycles(40)
    value = regs.INJECT_ARM | (row << regs.INJECT_ROW_SHIFT) | (column << regs.INJECT_COL_SHIFT)
    value |= (regs.INJECT_TARGET_DATA << regs.INJECT_TARGET_SHIFT)
    value |= (lane << regs.INJECT_LANE_SHIFT) | regs.INJECT_DOUBLE
    await plane.write_reg(regs.REG_ECC_INJECT, value)
    fabric.log.info("header errors: double error armed in lane %d of word 0 at crosspoint "
                    "(%d, %d) of plane %d", lane, row, column, plane.index)


@on_planes(2)
async def test_planes_header_errors(dut):
    """Header bit errors after the CRC, link errors and ECC errors in word 0 of a sprayed flow."""
    length = fault_cycles()
    fabric = PlaneFabric(dut, seed=3516, cycle_limit=length + 40000, timeout=FAULT_TIMEOUT)
    await fabric.start()
    for plane in fabric.plane:
        await set_columns(plane, CUT_THRESHOLD)
    src, dst = fabric.rng.sample(range(fabric.num_ports), 2)
    name = f"header errors on the flow {src} to {dst}"
    start = fabric.cycle
    fabric.attach(src, fabric.stream(src, [dst], 0.9, start, start + length))
    armed = {}
    kinds = {"flip": [], "flip with tuser": [], "tuser": [], "ecc": []}

    # Corrupt one packet in 20 after its CRC is made, or flag a link error on its last word
    def corrupt(packet, index):
        if index in armed:
            lane = armed.pop(index)
            stored = list(packet.words[:packet.declared_words])
            stored[0] ^= 3 << (LANE_W * lane)
            packet.altered[dst] = (stored, True)
            fabric.plane[index].stats.ecc_event(dst, "data_uncorr", fabric.cycle,
                                                fabric.cycle + 4000)
            kinds["ecc"].append(packet)
            return
        if fabric.rng.random() >= 0.05:
            return
        kind = fabric.rng.choice(["flip", "flip with tuser", "tuser"])
        if kind != "tuser":
            packet.header_flip = fabric.rng.randrange(D["HDR_CRC_LSB"] + D["HDR_CRC_W"])
            packet.crc_ok = False
            stamp_header(packet, index, packet.seq)
        if kind != "flip":
            packet.tuser[-1] = 1
            packet.cut_either = True
        kinds[kind].append(packet)

    fabric.sprayers[src].on_send = corrupt
    await wait_until(fabric, start + length // 3, name)

    # Lane 1 holds the header CRC, so that packet is a hole, and lane 3 is payload only
    for lane in (1, 3):
        plane = fabric.plane[fabric.rng.randrange(PLANES)]
        await arm_word_zero(fabric, plane, src, dst, lane)
        armed[plane.index] = lane
        plane.held.discard(src)
        while plane.index in armed:
            await fabric.cycles(1)
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    fabric.log.info("%s: %s, %d skipped at once, %d holes closed by %d reorder timeouts", name,
                    ", ".join(f"{len(packets)} {kind}" for kind, packets in kinds.items()),
                    result.skipped, result.holes, result.timeouts)
    for kind, packets in kinds.items():
        if not packets:
            fabric.error(f"{name}: no packet with {kind}")
    assert not fabric.errors, fabric.errors[0]


@on_planes(2)
async def test_planes_multicast_pinned(dut):
    """Multicast of each input and class stays on its plane while unicast is sprayed."""
    fabric, start, length = await loaded_fabric(dut, 3517, False, load=0.6, mode=MODE_FOUR,
                                                multicast=0.15)
    name = "multicast pinned"
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    copies = sum(fabric.multicast_seen.values())
    fabric.log.info("%s: %d multicast copies delivered, by plane %s, %d out-of-order unicast "
                    "arrivals", name, copies, dict(fabric.multicast_seen), result.out_of_order)
    if not copies or result.holes or result.timeouts:
        fabric.error(f"{name}: {copies} multicast copies, {result.holes} holes")
    assert not fabric.errors, fabric.errors[0]


@on_planes(2)
async def test_planes_commit_mid_traffic(dut):
    """PLANE_ID and STAMP_CTRL committed under a permutation, each packet judged one way."""
    ports = int(knob("MCQ_NUM_PORTS", 4))
    fabric, start, length = await loaded_fabric(
        dut, 3518, True, load=0.9, destinations=lambda src: [(src + 1) % ports])
    fabric.sole_source = [(port - 1) % ports for port in range(ports)]
    name = "commit in mid-traffic"
    checked = fabric.plane[fabric.rng.randrange(PLANES)]
    stamped = fabric.plane[fabric.rng.randrange(PLANES)]
    row = fabric.rng.randrange(ports)
    await checked.commit_plane(False)
    commits = []
    wrong = []

    # Send headers of the wrong plane on the checked plane, away from its commit
    def mislabel(packet, index):
        if index != checked.index or fabric.rng.random() >= 0.3:
            return
        if commits and commits[0] - COMMIT_MARGIN <= fabric.cycle <= commits[-1] + COMMIT_MARGIN:
            return
        stamp_header(packet, index, packet.seq, (index + 1) % PLANES)
        packet.wrong_before = not checked.model.plane_check
        wrong.append(packet)

    fabric.sprayers[row].on_send = mislabel

    # Stamping off, the plane check on, then stamping on again
    await wait_until(fabric, start + length // 4, name)
    await stamped.commit_stamp(False)
    fabric.log.info("%s: stamping off on plane %d at link cycle %d", name, stamped.index,
                    fabric.cycle)
    await wait_until(fabric, start + length // 2, name)
    commits.append(fabric.cycle + 2 * COMMIT_MARGIN)
    await fabric.cycles(2 * COMMIT_MARGIN)
    await checked.commit_plane(True)
    commits.append(fabric.cycle)
    fabric.log.info("%s: plane check on for plane %d at link cycle %d", name, checked.index,
                    fabric.cycle)
    await wait_until(fabric, start + 3 * length // 4, name)
    await stamped.commit_stamp(True)
    fabric.log.info("%s: stamping on again on plane %d at link cycle %d", name, stamped.index,
                    fabric.cycle)
    await wait_until(fabric, start + length, name)
    result = await fabric.finish()
    early = [packet for packet in wrong if packet.wrong_before]
    late = [packet for packet in wrong if not packet.wrong_before]
    fabric.log.info("%s: %d headers of the wrong plane before the check, %d delivered, %d after "
                    "it, %d dropped, %d packets stamped either way near the commits, %d holes",
                    name, len(early), sum(1 for packet in early if packet.delivered), len(late),
                    sum(1 for packet in late if not packet.delivered),
                    stamped.stamp_window.either, result.holes)
    if any(not packet.delivered for packet in early) or any(packet.delivered for packet in late):
        fabric.error(f"{name}: a header of the wrong plane was judged under the other setting")
    if not early or not late:
        fabric.error(f"{name}: {len(early)} wrong headers before and {len(late)} after the "
                     f"check commit")
    assert not fabric.errors, fabric.errors[0]
