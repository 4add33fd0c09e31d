# Statistics unit tests

from collections import deque

import cocotb

from stats_model import (CLASS_STRIDE, CLASSES, STAT_BASE, STAT_MASK, STAT_STRIDE, Events,
                         StatsModel)
from unit_bench import Bench, get
from unit_defs import D, bit_index, pack, regs

ALL_CAUSES = regs.INT_MASK
LOW_MASK = (1 << D["STAT_W"]) - 1
HIGH_SHIFT = D["STAT_W"]
DISC_CODES = [D["DISC_MARKED"], D["DISC_ERRORED"], D["DISC_DISABLED"], D["DISC_DRAIN"],
              D["DISC_TIMEOUT"]]

# Wait states allowed on a forwarded access, and the cycles after which an
# event is certain to be visible in every counter
MAX_WAIT = 3
LAG = 8
QUIET = 12

ARM = regs.INJECT_ARM


def inject_word(row, column, target, lane=0, double=0, arm=1):
    return (row << regs.INJECT_ROW_SHIFT | column << regs.INJECT_COL_SHIFT
            | target << regs.INJECT_TARGET_SHIFT | lane << regs.INJECT_LANE_SHIFT
            | (regs.INJECT_DOUBLE if double else 0) | (regs.INJECT_ARM if arm else 0))


class StatsBench(Bench):

    def __init__(self, dut, seed, max_cycles):
        super().__init__(dut, seed, max_cycles)
        self.ports = len(dut.s_evt_packet_in)
        self.model = StatsModel(self.ports)
        self.lagged = StatsModel(self.ports)
        self.recent = deque()
        self.density = 0.0
        self.burst_every = 0
        self.forced = None
        self.causes = 0
        self.cause_cycles = []
        self.crosspoints = None

    # Reset the unit and quiet every input
    async def reset(self, stale_times=False):
        dut = self.dut
        dut.rst.value = 1
        dut.s_fwd_valid.value = 0
        dut.s_fwd_addr.value = 0
        dut.s_fwd_write.value = 0
        dut.s_fwd_wdata.value = 0
        dut.s_fwd_strb.value = 0
        dut.s_inject_done.value = 0
        self.drive(Events(self.ports))

        # Hold nonzero residence times without valid, which must not count
        if stale_times:
            times = [self.rng.randrange(1, 1 << D["STAMP_W"]) for _ in range(self.ports)]
            dut.s_evt_res_time.value = pack(times, D["STAMP_W"])
        for _ in range(6):
            await self.step()
        dut.rst.value = 0
        await self.step()

    # Draw the events of one cycle
    def random_events(self):
        rng = self.rng
        ports = self.ports
        events = Events(ports)
        burst = self.burst_every and rng.randrange(self.burst_every) == 0
        density = 1.0 if burst else self.density
        if density == 0.0:
            return events
        rare = 1.0 if burst else density / 4
        for port in range(ports):
            if rng.random() < density:
                events.packet_in[port] = (rng.randrange(CLASSES), rng.randrange(32, 321, 4))
            if rng.random() < density:
                events.packet_out[port] = (rng.randrange(CLASSES), rng.randrange(32, 321, 4),
                                           int(rng.random() < 0.3))
            if rng.random() < density:
                events.discard[port] = rng.choice(DISC_CODES)
            if rng.random() < density:
                events.residence[port] = rng.randrange(1 << D["STAMP_W"])
                if rng.random() < 0.5:
                    events.congested.add(port)
            for name in ("protocol", "disabled", "marked", "link_loss", "length", "data_corr",
                         "data_uncorr"):
                if rng.random() < rare:
                    getattr(events, name).add(port)
            if port in events.protocol and rng.random() < 0.5:
                events.plane.add(port)
            if rng.random() < rare / 8:
                events.drain_done.add(port)
            for other in range(ports):
                for name in ("credit_viol", "desc_corr", "desc_uncorr"):
                    if rng.random() < rare:
                        getattr(events, name).add((port, other))
        return events

    def drive(self, events):
        dut = self.dut
        ports = self.ports

        def vector(items):
            return sum(1 << item for item in items)

        def matrix(items):
            return sum(1 << (column * ports + row) for column, row in items)

        dut.s_evt_packet_in.value = vector(events.packet_in)
        dut.s_evt_in_class.value = pack([events.packet_in.get(p, (0, 0))[0] for p in range(ports)],
                                        D["CLASS_W"])
        dut.s_evt_in_bytes.value = pack([events.packet_in.get(p, (0, 0))[1] for p in range(ports)],
                                        D["LEN_W"])
        dut.s_evt_protocol.value = vector(events.protocol)
        dut.s_evt_disabled.value = vector(events.disabled)
        dut.s_evt_marked.value = vector(events.marked)
        dut.s_evt_link_loss.value = vector(events.link_loss)
        dut.s_evt_length.value = vector(events.length)
        dut.s_evt_plane.value = vector(events.plane)
        dut.s_evt_credit_viol.value = matrix(events.credit_viol)
        dut.s_evt_desc_corr.value = matrix(events.desc_corr)
        dut.s_evt_desc_uncorr.value = matrix(events.desc_uncorr)
        dut.s_evt_data_corr.value = vector(events.data_corr)
        dut.s_evt_data_uncorr.value = vector(events.data_uncorr)
        dut.s_evt_discard.value = vector(events.discard)
        dut.s_evt_discard_reason.value = pack(
            [events.discard.get(p, 0) for p in range(ports)], D["DISC_W"])
        out = [events.packet_out.get(p, (0, 0, 0)) for p in range(ports)]
        dut.s_evt_packet_out.value = vector(events.packet_out)
        dut.s_evt_out_class.value = pack([item[0] for item in out], D["CLASS_W"])
        dut.s_evt_out_bytes.value = pack([item[1] for item in out], D["LEN_W"])
        dut.s_evt_out_poisoned.value = pack([item[2] for item in out], 1) | vector(events.filler_end)
        dut.s_evt_res_valid.value = vector(events.residence)
        dut.s_evt_res_time.value = pack([events.residence.get(p, 0) for p in range(ports)],
                                        D["STAMP_W"])
        dut.s_evt_drain_done.value = vector(events.drain_done)
        dut.s_evt_congested.value = vector(events.congested)

    # Advance one cycle with the current traffic
    async def tick(self):
        events = self.forced if self.forced is not None else self.random_events()
        self.forced = None
        self.drive(events)
        if self.crosspoints is not None:
            self.crosspoints.cycle(self.dut, self.cycle)
        self.model.apply(events)
        self.recent.append(events)
        if len(self.recent) > LAG:
            self.lagged.apply(self.recent.popleft())
        causes = events.causes()
        if causes:
            self.causes |= causes
            self.cause_cycles.append((self.cycle, causes))
        await self.step()

    async def quiet(self, cycles=QUIET):
        density, burst = self.density, self.burst_every
        self.density, self.burst_every = 0.0, 0
        for _ in range(cycles):
            await self.tick()
        self.density, self.burst_every = density, burst

    # Make one forwarded access and check its wait states
    async def access(self, address, write=False, data=0, strobe=0xF):
        dut = self.dut
        dut.s_fwd_valid.value = 1
        dut.s_fwd_addr.value = address
        dut.s_fwd_write.value = int(write)
        dut.s_fwd_wdata.value = data
        dut.s_fwd_strb.value = strobe
        request_cycle = self.cycle
        await self.tick()
        dut.s_fwd_valid.value = 0
        cycles = 1
        while not get(dut.m_fwd_ack):
            if cycles > MAX_WAIT + 1:
                self.error(f"access {address:#06x}: no acknowledge after {cycles} cycles")
                return 0, 1
            await self.tick()
            cycles += 1
        rdata = get(dut.m_fwd_rdata)
        error = get(dut.m_fwd_error)
        if error and rdata:
            self.error(f"access {address:#06x}: error returned data {rdata:#x}")
        self.last_request = request_cycle
        return rdata, error

    async def read(self, address):
        return await self.access(address)

    async def write(self, address, data, strobe=0xF):
        return await self.access(address, True, data, strobe)

    # Read a counter and check it lies between the lagged and current model
    async def check_counter(self, address, exact=False):
        decoded = self.model.decode(address)
        low = self.lagged.full_value(decoded)
        kind, _port, key = decoded
        value, error = await self.read(address)
        if kind == "class" and key[0].endswith("bytes"):
            high, high_error = await self.read(address + 4)
            error |= high_error
            value |= high << HIGH_SHIFT
        high_bound = self.model.full_value(decoded)
        if error:
            self.error(f"counter {address:#06x}: error on a mapped counter")
        elif exact and value != high_bound:
            self.error(f"counter {address:#06x} {key}: read {value:#x}, model {high_bound:#x}")
        elif not exact and not low <= value <= high_bound:
            self.error(f"counter {address:#06x} {key}: read {value:#x}, model between "
                       f"{low:#x} and {high_bound:#x}")
        return value

    # Preload byte counters near the carry into bit 32
    def preload(self, ports):
        for port in ports:
            unit = self.dut.g_port[port].u_port
            for name in ("in_bytes", "out_bytes"):
                values = [(self.rng.randrange(1, 0x7FFF) << 32) | (LOW_MASK - self.rng.randrange(4000))
                          for _ in range(CLASSES)]
                getattr(unit, name + "_reg").value = pack(values, D["BYTES_W"])
                for cls, value in enumerate(values):
                    self.model.classes[name][port][cls] = value
                    self.lagged.classes[name][port][cls] = value


class CrosspointModel:
    """The armed crosspoint of every column, corrupting one write per arming.

    Each column registers the injection settings once before its crosspoints,
    so the crosspoints act on the settings of the cycle before.
    """

    def __init__(self, ports):
        self.ports = ports
        self.spent = [False] * ports
        self.generation = [0] * ports
        self.done = 0
        self.writing = set()
        self.corruptions = []
        self.column_copy = (0, 0, 0)

    # Report last cycle's corruption and make this cycle's
    def cycle(self, dut, now):
        dut.s_inject_done.value = self.done
        arm, generation, row = self.column_copy
        self.column_copy = (get(dut.cfg_inject_arm), get(dut.cfg_inject_generation),
                            get(dut.cfg_inject_row))
        self.done = 0
        for column in range(self.ports):
            armed = bool(arm >> column & 1)
            rearm = generation != self.generation[column]
            corrupt = armed and (not self.spent[column] or rearm) and column in self.writing
            if corrupt:
                self.done |= 1 << column
                self.corruptions.append((now, column, row, generation))
            self.spent[column] = armed and ((self.spent[column] and not rearm) or corrupt)
            self.generation[column] = generation


def stat(port, offset):
    return STAT_BASE + port * STAT_STRIDE + offset


@cocotb.test()
async def test_counters_random(dut):
    """Random simultaneous events on every row and column with reads in between."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED, 40000)
    await bench.start()
    await bench.reset()
    preloaded = sorted(bench.rng.sample(range(bench.ports), min(4, bench.ports)))
    bench.preload(preloaded)
    bench.log.info("ports %d, byte counters preloaded near the 32-bit carry on ports %s",
                   bench.ports, preloaded)

    # Run traffic with every source at once now and then, and read as it runs
    bench.density = 0.3
    bench.burst_every = 40
    addresses = bench.model.all_counters()
    for round_index in range(600):
        address = bench.rng.choice(addresses)
        await bench.check_counter(address)
        if round_index % 100 == 99:
            bench.log.info("random reads: %d done at cycle %d", round_index + 1, bench.cycle)

    # Stop the traffic, let the pipelines settle and read every counter exactly
    bench.density = 0.0
    bench.burst_every = 0
    await bench.quiet()
    bench.log.info("exact read of %d counters", len(addresses))
    for address in addresses:
        await bench.check_counter(address, exact=True)

    # Read every maximum residence twice, the second after its clear
    for port in range(bench.ports):
        address = stat(port, regs.REG_STAT_MAX_RES_OFFSET)
        expected = bench.model.events[port]["MAX_RES"]
        first, _ = await bench.read(address)
        second, _ = await bench.read(address)
        bench.model.clear_max_res(port)
        if first != expected or second != 0:
            bench.error(f"MAX_RES port {port}: read {first:#x} then {second:#x}, "
                        f"model {expected:#x} then 0")

    # Check the causes seen
    status, _ = await bench.read(regs.REG_INT_STATUS)
    bench.log.info("INT_STATUS %#04x, model %#04x", status, bench.causes)
    if status != bench.causes:
        bench.error(f"INT_STATUS {status:#04x}, model {bench.causes:#04x}")
    bench.finish()


@cocotb.test()
async def test_max_res_clear(dut):
    """A residence reported around a clearing read is never lost."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 1, 4000)
    await bench.start()
    await bench.reset()
    port = bench.rng.randrange(bench.ports)
    address = stat(port, regs.REG_STAT_MAX_RES_OFFSET)

    for offset in range(-4, 8):
        # Clear the maximum and report an old time
        old = bench.rng.randrange(1, 1000)
        new = bench.rng.randrange(1001, 1 << D["STAMP_W"])
        await bench.read(address)
        events = Events(bench.ports)
        events.residence[port] = old
        bench.forced = events
        await bench.quiet()

        # Report the new time at the given offset from the read request
        first, second = await max_res_race(bench, address, port, offset, new)
        expected_first = {old, new} if -2 <= offset <= 3 else ({new} if offset < -2 else {old})
        bench.log.info("MAX_RES offset %+d: read %d then %d (old %d, new %d)",
                       offset, first, second, old, new)
        if first not in expected_first:
            bench.error(f"MAX_RES offset {offset}: first read {first}, expected one of "
                        f"{sorted(expected_first)}")
        elif second != (0 if first == new else new):
            bench.error(f"MAX_RES offset {offset}: second read {second} after {first}, "
                        f"residence {new} lost or counted twice")
    bench.finish()


async def max_res_race(bench, address, port, offset, time):
    """Read MAX_RES with a residence reported offset cycles after the request."""
    dut = bench.dut
    events = Events(bench.ports)
    events.residence[port] = time
    if offset < 0:
        bench.forced = events
        for _ in range(-offset - 1):
            await bench.tick()
            bench.forced = Events(bench.ports)
        await bench.tick()
    schedule = {offset: events} if offset >= 0 else {}
    dut.s_fwd_valid.value = 1
    dut.s_fwd_addr.value = address
    dut.s_fwd_write.value = 0
    dut.s_fwd_strb.value = 0xF
    first = None
    for step in range(offset + MAX_WAIT + 3 if offset >= 0 else MAX_WAIT + 3):
        bench.forced = schedule.get(step, Events(bench.ports))
        await bench.tick()
        dut.s_fwd_valid.value = 0
        if first is None and get(dut.m_fwd_ack):
            first = get(dut.m_fwd_rdata)
    await bench.quiet()
    second, _ = await bench.read(address)
    return first, second


@cocotb.test()
async def test_int_status_race(dut):
    """An event in the cycle of its clearing write keeps the cause set."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 2, 6000)
    await bench.start()
    await bench.reset()
    dut = bench.dut

    # Enable every cause and set them all with INT_SET
    await bench.write(regs.REG_INT_ENABLE, ALL_CAUSES)
    enable, _ = await bench.read(regs.REG_INT_ENABLE)
    if enable != ALL_CAUSES:
        bench.error(f"INT_ENABLE read {enable:#04x}")
    await bench.write(regs.REG_INT_SET, ALL_CAUSES)
    set_read, _ = await bench.read(regs.REG_INT_SET)
    status, _ = await bench.read(regs.REG_INT_STATUS)
    await bench.quiet(3)
    if status != ALL_CAUSES or set_read != 0 or not get(dut.irq):
        bench.error(f"after INT_SET: INT_STATUS {status:#04x}, INT_SET read {set_read:#x}, "
                    f"irq {get(dut.irq)}")

    # Clear one cause with its event at each offset from the write
    makers = {
        bit_index(regs.INT_PROTOCOL): lambda e, p: e.protocol.add(p),
        bit_index(regs.INT_CREDIT_VIOL): lambda e, p: e.credit_viol.add((p, bench.ports - 1 - p)),
        bit_index(regs.INT_DESC_UNCORR): lambda e, p: e.desc_uncorr.add((p, 0)),
        bit_index(regs.INT_DATA_UNCORR): lambda e, p: e.data_uncorr.add(p),
        bit_index(regs.INT_CORRECTED): lambda e, p: e.desc_corr.add((p, p)),
        bit_index(regs.INT_DRAIN_DONE): lambda e, p: e.drain_done.add(p),
        bit_index(regs.INT_TIMEOUT): lambda e, p: e.discard.__setitem__(p, D["DISC_TIMEOUT"]),
        bit_index(regs.INT_LINK_LOSS): lambda e, p: e.link_loss.add(p),
    }
    for cause, make in makers.items():
        await bench.write(regs.REG_INT_STATUS, ALL_CAUSES)
        outcomes = []
        for offset in range(-6, 7):
            await bench.write(regs.REG_INT_SET, 1 << cause)
            await bench.quiet(4)
            events = Events(bench.ports)
            make(events, bench.rng.randrange(bench.ports))
            kept = await clear_race(bench, cause, offset, events)
            outcomes.append(kept)
            await bench.quiet(4)
            irq = get(dut.irq)
            status, _ = await bench.read(regs.REG_INT_STATUS)
            if irq != int(status != 0):
                bench.error(f"cause {cause}: irq {irq} with INT_STATUS {status:#04x}")
            await bench.write(regs.REG_INT_STATUS, ALL_CAUSES)
        bench.log.info("cause %d: kept at offsets -6..+6: %s", cause,
                       "".join(str(int(kept)) for kept in outcomes))

        # An event well before the write is cleared, one after the acknowledge is kept
        if outcomes[0] or not outcomes[-1]:
            bench.error(f"cause {cause}: event before the clear kept or after it lost: {outcomes}")
        first_kept = outcomes.index(True)
        if not all(outcomes[first_kept:]):
            bench.error(f"cause {cause}: outcome not monotonic in the offset: {outcomes}")

    # Check irq against the enable
    await bench.write(regs.REG_INT_SET, regs.INT_LINK_LOSS)
    await bench.write(regs.REG_INT_ENABLE, ALL_CAUSES ^ regs.INT_LINK_LOSS)
    await bench.quiet(3)
    if get(dut.irq):
        bench.error("irq high with its only set cause disabled")
    await bench.write(regs.REG_INT_ENABLE, ALL_CAUSES)
    await bench.quiet(3)
    if not get(dut.irq):
        bench.error("irq low with a set and enabled cause")
    bench.finish()


async def clear_race(bench, cause, offset, events):
    """Clear a cause with its event offset cycles from the write request."""
    dut = bench.dut
    if offset < 0:
        bench.forced = events
        for _ in range(-offset):
            await bench.tick()
    dut.s_fwd_valid.value = 1
    dut.s_fwd_addr.value = regs.REG_INT_STATUS
    dut.s_fwd_write.value = 1
    dut.s_fwd_wdata.value = 1 << cause
    dut.s_fwd_strb.value = 0xF
    for step in range(max(offset, 0) + MAX_WAIT + 2):
        bench.forced = events if step == offset else Events(bench.ports)
        await bench.tick()
        dut.s_fwd_valid.value = 0
    await bench.quiet(4)
    status, _ = await bench.read(regs.REG_INT_STATUS)
    return bool(status >> cause & 1)


@cocotb.test()
async def test_inject(dut):
    """ECC_INJECT arms one column, clears on done and refuses bad settings."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 3, 4000)
    await bench.start()
    await bench.reset()
    dut = bench.dut
    ports = bench.ports
    address = regs.REG_ECC_INJECT

    for trial in range(8):
        row = bench.rng.randrange(ports)
        column = bench.rng.randrange(ports)
        target = bench.rng.randrange(3)
        lane = bench.rng.randrange(4)
        double = bench.rng.randrange(2)
        word = inject_word(row, column, target, lane, double)
        _, error = await bench.write(address, word)
        value, _ = await bench.read(address)
        arm = get(dut.cfg_inject_arm)
        outputs = (get(dut.cfg_inject_row), get(dut.cfg_inject_target), get(dut.cfg_inject_lane),
                   get(dut.cfg_inject_double))
        bench.log.info("inject %d: wrote %#010x, read %#010x, arm vector %#x", trial, word,
                       value, arm)
        if error or value != word or arm != 1 << column or outputs != (row, target, lane, double):
            bench.error(f"inject {trial}: wrote {word:#010x}, error {error}, read {value:#010x}, "
                        f"arm {arm:#x}, outputs {outputs}")

        # Report the corruption from the armed column, or disarm by a write
        # The disarming write clears the whole top byte, double included.
        if trial % 2 == 0:
            dut.s_inject_done.value = 1 << column
            await bench.tick()
            dut.s_inject_done.value = 0
            expected = word & ~ARM
        else:
            await bench.write(address, 0, strobe=0x8)
            expected = word & 0x00FF_FFFF
        await bench.quiet(2)
        value, _ = await bench.read(address)
        if value != expected or get(dut.cfg_inject_arm):
            bench.error(f"inject {trial}: after done or disarm read {value:#010x}, "
                        f"arm vector {get(dut.cfg_inject_arm):#x}")

    # Refuse an arming write with target 3 or an index past the ports
    before, _ = await bench.read(address)
    refused = [inject_word(0, 0, 3)]
    if ports < 32:
        refused += [inject_word(ports, 0, 0), inject_word(0, ports, 0)]
    else:
        bench.log.info("inject: index refusals need fewer than 32 ports, not run at %d", ports)
    for word in refused:
        _, error = await bench.write(address, word)
        value, _ = await bench.read(address)
        if not error or value != before or get(dut.cfg_inject_arm):
            bench.error(f"inject: write {word:#010x} not refused (error {error}, "
                        f"read {value:#010x})")

    # Accept target 3 while not arming
    word = inject_word(1, 1, 3, arm=0)
    _, error = await bench.write(address, word)
    value, _ = await bench.read(address)
    if error or value != word:
        bench.error(f"inject: disarmed write {word:#010x} gave error {error}, read {value:#010x}")

    # Keep a new arming write that meets the done pulse of the old setting
    await bench.write(address, inject_word(0, 0, 0))
    dut.s_fwd_valid.value = 1
    dut.s_fwd_addr.value = address
    dut.s_fwd_write.value = 1
    dut.s_fwd_wdata.value = inject_word(1, 1, 2)
    await bench.tick()
    dut.s_fwd_valid.value = 0
    dut.s_inject_done.value = 1
    await bench.tick()
    dut.s_inject_done.value = 0
    await bench.quiet(4)
    value, _ = await bench.read(address)
    if value != inject_word(1, 1, 2) or get(dut.cfg_inject_arm) != 2:
        bench.error(f"inject: write meeting a done pulse read {value:#010x}, "
                    f"arm vector {get(dut.cfg_inject_arm):#x}")
    bench.finish()


@cocotb.test()
async def test_unmapped(dut):
    """Gaps of the statistics space answer with an error, counters ignore writes."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 4, 3000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    last = D["REG_STAT_LAST"]
    gaps = [stat(0, 0x18), stat(0, 0x1C), stat(ports - 1, 3 * CLASS_STRIDE + 0x18),
            stat(0, last + 4), stat(ports - 1, 0xFC), stat(ports, 0),
            regs.REG_PROTO_ERRORS + 4, stat(0, 2)]
    for address in gaps:
        value, error = await bench.read(address)
        bench.log.info("unmapped %#06x: error %d, data %#x", address, error, value)
        if not error or value:
            bench.error(f"unmapped {address:#06x}: error {error}, data {value:#x}")

    # Count a few events, then write the counter and read it unchanged
    bench.density = 0.5
    for _ in range(20):
        await bench.tick()

    # Keep the accesses below free of events, so the read is exact
    bench.density = 0.0
    await bench.quiet()
    address = stat(0, regs.REG_STAT_IN_PKTS_OFFSET)
    _, error = await bench.write(address, 0)
    if error:
        bench.error("write to a counter gave an error")
    await bench.check_counter(address, exact=True)
    bench.finish()



@cocotb.test()
async def test_inject_rearm(dut):
    """A rewrite of ECC_INJECT within four cycles of a done pulse still corrupts once."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 5, 8000)
    await bench.start()
    await bench.reset()
    dut = bench.dut
    ports = bench.ports
    address = regs.REG_ECC_INJECT
    crosspoints = CrosspointModel(ports)
    bench.crosspoints = crosspoints

    for offset in range(-4, 5):
        for same_column in (True, False):
            # Arm the first setting with no write in its column
            crosspoints.writing = set()
            old_column = bench.rng.randrange(ports)
            new_column = old_column if same_column else \
                (old_column + 1 + bench.rng.randrange(ports - 1)) % ports
            old_row = bench.rng.randrange(ports)
            new_row = bench.rng.randrange(ports)
            await bench.write(address, inject_word(old_row, old_column, 0))
            await bench.quiet(2)
            old_generation = get(dut.cfg_inject_generation)
            first = len(crosspoints.corruptions)

            # Request the rewrite, with one write into the old column at the offset
            new_word = inject_word(new_row, new_column, 2)
            for step in range(min(offset, 0), max(offset, 0) + MAX_WAIT + 2):
                crosspoints.writing = {old_column} if step == offset else set()
                dut.s_fwd_valid.value = int(step == 0)
                dut.s_fwd_addr.value = address
                dut.s_fwd_write.value = 1
                dut.s_fwd_wdata.value = new_word
                dut.s_fwd_strb.value = 0xF
                await bench.tick()
            dut.s_fwd_valid.value = 0
            new_generation = get(dut.cfg_inject_generation)

            # Let every column write until the new setting has been used
            crosspoints.writing = set(range(ports))
            await bench.quiet(6)
            crosspoints.writing = set()
            value, _ = await bench.read(address)
            made = crosspoints.corruptions[first:]
            old_made = [item for item in made if item[3] == old_generation]
            new_made = [item for item in made if item[3] == new_generation]
            bench.log.info("rewrite at offset %+d, %s column: %d old and %d new corruptions, "
                           "read %#010x", offset, "same" if same_column else "other",
                           len(old_made), len(new_made), value)
            # The column's copy holds the old setting for one more cycle
            expected_old = 1 if offset <= 2 else 0
            if new_generation == old_generation:
                bench.error(f"offset {offset}: generation did not toggle on the rewrite")
            if len(old_made) != expected_old or any(item[1] != old_column for item in old_made):
                bench.error(f"offset {offset}: old setting corruptions {old_made}, "
                            f"expected {expected_old} in column {old_column}")
            if [item[1:3] for item in new_made] != [(new_column, new_row)]:
                bench.error(f"offset {offset}: new setting corruptions {new_made}, "
                            f"expected one at ({new_row}, {new_column})")
            if value != new_word & ~ARM or get(dut.cfg_inject_arm):
                bench.error(f"offset {offset}: read {value:#010x} after the corruption, "
                            f"arm vector {get(dut.cfg_inject_arm):#x}")

    # Rewrite the same setting while armed and expect a second corruption
    crosspoints.writing = set()
    word = inject_word(1 % ports, 2 % ports, 0)
    await bench.write(address, word)
    await bench.write(address, word)
    first = len(crosspoints.corruptions)
    crosspoints.writing = {2 % ports}
    await bench.quiet(4)
    crosspoints.writing = set()
    await bench.write(address, word)
    crosspoints.writing = {2 % ports}
    await bench.quiet(4)
    count = len(crosspoints.corruptions) - first
    bench.log.info("same setting written twice while armed: %d corruptions", count)
    if count != 2:
        bench.error(f"same setting rewritten after its corruption: {count} corruptions, "
                    f"expected 2")
    bench.crosspoints = None
    bench.finish()


@cocotb.test()
async def test_read_only_writes(dut):
    """Writes to counters and MAX_RES change nothing and give no error."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 6, 60000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    bench.preload(range(ports))

    # Count some traffic, with residences on every output
    bench.density = 0.5
    for _ in range(40):
        await bench.tick()
    bench.density = 0.0
    await bench.quiet()

    # Write every counter with random data and strobes
    addresses = bench.model.all_counters()
    for port in range(ports):
        addresses.append(stat(port, regs.REG_STAT_MAX_RES_OFFSET))
        for cls in range(CLASSES):
            for field in (regs.REG_STAT_IN_BYTES_HI_OFFSET, regs.REG_STAT_OUT_BYTES_HI_OFFSET):
                addresses.append(stat(port, cls * CLASS_STRIDE + field))
    bench.log.info("writing %d read-only addresses", len(addresses))
    for address in addresses:
        _, error = await bench.write(address, bench.rng.getrandbits(32),
                                     bench.rng.randrange(1, 16))
        if error:
            bench.error(f"write to read-only {address:#06x} gave an error")
    await bench.quiet()

    # Keep the latched high bits across a write to another low word
    for trial in range(8):
        first_port, second_port = bench.rng.sample(range(ports), 2) if ports > 1 else (0, 0)
        cls = bench.rng.randrange(CLASSES)
        low_address = stat(first_port, cls * CLASS_STRIDE + regs.REG_STAT_IN_BYTES_LO_OFFSET)
        other_low = stat(second_port, cls * CLASS_STRIDE + regs.REG_STAT_OUT_BYTES_LO_OFFSET)
        expected = bench.model.classes["in_bytes"][first_port][cls] >> HIGH_SHIFT
        await bench.read(low_address)
        await bench.write(other_low, 0)
        high, _ = await bench.read(low_address + 4)
        if high != expected:
            bench.error(f"latch {trial}: high word {high:#x} after a write to {other_low:#06x}, "
                        f"expected {expected:#x}")
    bench.log.info("latch kept across writes to other low words")

    # Read every counter and the maximum residences unchanged
    for address in bench.model.all_counters():
        await bench.check_counter(address, exact=True)
    for port in range(ports):
        expected = bench.model.events[port]["MAX_RES"]
        value, _ = await bench.read(stat(port, regs.REG_STAT_MAX_RES_OFFSET))
        bench.model.clear_max_res(port)
        if value != expected:
            bench.error(f"MAX_RES port {port}: read {value:#x} after a write, "
                        f"expected {expected:#x}")
    bench.log.info("every counter and MAX_RES unchanged by the writes")
    bench.finish()


@cocotb.test()
async def test_filler_not_poisoned(dut):
    """A poison flag without a packet, as a filler ends, is not counted."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 7, 4000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    for _ in range(50):
        events = Events(ports)
        for port in range(ports):
            choice = bench.rng.randrange(4)
            if choice == 1:
                events.filler_end.add(port)
            elif choice == 2:
                events.packet_out[port] = (bench.rng.randrange(CLASSES), 64, 1)
        bench.forced = events
        await bench.tick()
    await bench.quiet()
    for port in range(ports):
        await bench.check_counter(stat(port, regs.REG_STAT_OUT_POISONED_OFFSET), exact=True)
    bench.log.info("OUT_POISONED counts packets only on %d outputs", ports)
    bench.finish()


@cocotb.test()
async def test_reset_values(dut):
    """Every counter, maximum and cause reads zero after a reset with no events."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 11, 8000)
    await bench.start()
    await bench.reset(stale_times=True)
    await bench.quiet()

    # Read every counter against the model, which has seen no event
    addresses = bench.model.all_counters()
    for address in addresses:
        await bench.check_counter(address, exact=True)

    # Read every maximum residence, which no residence has set
    for port in range(bench.ports):
        value, _ = await bench.read(stat(port, regs.REG_STAT_MAX_RES_OFFSET))
        if value != 0:
            bench.error(f"MAX_RES port {port} reads {value:#x} after reset, expected 0")

    # Check the causes and the interrupt line
    status, _ = await bench.read(regs.REG_INT_STATUS)
    if status != 0 or get(dut.irq) != 0:
        bench.error(f"INT_STATUS {status:#04x} and irq {get(dut.irq)} after reset")
    bench.log.info("reset values: %d counters and %d maxima read zero", len(addresses), bench.ports)
    bench.finish()


@cocotb.test()
async def test_in_plane_wrap(dut):
    """IN_PLANE counts plane mismatches beside IN_PROTO and wraps at 32 bits."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 12, 8000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    index = (regs.REG_STAT_IN_PLANE_OFFSET - regs.REG_STAT_IN_PROTO_OFFSET) // 4
    start = STAT_MASK - 20

    # Load every port's IN_PLANE just below the carry
    for port in range(ports):
        unit = dut.g_port[port].u_port
        values = get(unit.event_reg)
        values &= ~(STAT_MASK << (index * D["STAT_W"]))
        values |= start << (index * D["STAT_W"])
        unit.event_reg.value = values
        bench.model.events[port]["IN_PLANE"] = start
        bench.lagged.events[port]["IN_PLANE"] = start

    # Send protocol errors, some of them plane mismatches, on random rows
    planes = 0
    for _ in range(200):
        events = Events(ports)
        for port in range(ports):
            if bench.rng.random() < 0.4:
                events.protocol.add(port)
                if bench.rng.random() < 0.6:
                    events.plane.add(port)
                    planes += 1
        bench.forced = events
        await bench.tick()
    await bench.quiet()
    bench.log.info("IN_PLANE: %d mismatches counted from %#x", planes, start)

    # Read IN_PLANE, IN_PROTO and PROTO_ERRORS exactly
    for port in range(ports):
        for offset in (regs.REG_STAT_IN_PLANE_OFFSET, regs.REG_STAT_IN_PROTO_OFFSET):
            await bench.check_counter(stat(port, offset), exact=True)
        wrapped = bench.model.events[port]["IN_PLANE"] > STAT_MASK
        bench.log.info("port %d: IN_PLANE %#x, wrapped %s", port,
                       bench.model.events[port]["IN_PLANE"] & STAT_MASK, wrapped)
    await bench.check_counter(regs.REG_PROTO_ERRORS, exact=True)
    bench.finish()


def marked_first_words(bench, ports, congested=True):
    """A residence on each listed column, every one of them marked or none."""
    events = Events(bench.ports)
    for port in ports:
        events.residence[port] = bench.rng.randrange(1 << D["STAMP_W"])
        if congested:
            events.congested.add(port)
    return events


async def count_race(bench, address, events, offset):
    """Read a counter with an event offset cycles from the request, and return the value
    read and the step of the acknowledge."""
    dut = bench.dut
    if offset < 0:
        bench.forced = events
        for _ in range(-offset - 1):
            await bench.tick()
            bench.forced = Events(bench.ports)
        await bench.tick()
    dut.s_fwd_valid.value = 1
    dut.s_fwd_addr.value = address
    dut.s_fwd_write.value = 0
    dut.s_fwd_strb.value = 0xF
    first, acknowledged = None, None
    for step in range(max(offset, 0) + MAX_WAIT + 3):
        bench.forced = events if step == offset else Events(bench.ports)
        await bench.tick()
        dut.s_fwd_valid.value = 0
        if first is None and get(dut.m_fwd_ack):
            first, acknowledged = get(dut.m_fwd_rdata), step
    return first, acknowledged


@cocotb.test()
async def test_out_congested(dut):
    """OUT_CONGESTED counts marked first words of every column at once and beside its reads."""
    bench = StatsBench(dut, cocotb.RANDOM_SEED + 13, 20000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    offset = D["REG_STAT_OUT_CONGESTED"]

    # Mark a first word on every column in each of five cycles, then read five unmarked
    bench.log.info("OUT_CONGESTED: five cycles of marks on all %d columns at once", ports)
    for _ in range(5):
        bench.forced = marked_first_words(bench, range(ports))
        await bench.tick()
    for _ in range(5):
        bench.forced = marked_first_words(bench, range(ports), congested=False)
        await bench.tick()
    await bench.quiet()
    for port in range(ports):
        value = await bench.check_counter(stat(port, offset), exact=True)
        if value != 5:
            bench.error(f"OUT_CONGESTED port {port} reads {value}, expected 5")

    # Report a mark at each offset from a read of the same counter
    outcomes = []
    for event_offset in range(-LAG, 8):
        port = bench.rng.randrange(ports)
        address = stat(port, offset)
        before = bench.model.events[port]["OUT_CONGESTED"]
        first, acknowledged = await count_race(bench, address,
                                               marked_first_words(bench, [port]), event_offset)
        await bench.quiet()
        second = await bench.check_counter(address, exact=True)
        outcomes.append(f"{event_offset:+d}:{(first or 0) - before}")
        if first is None:
            bench.error(f"offset {event_offset}: read of OUT_CONGESTED not acknowledged")
        elif first not in (before, before + 1):
            bench.error(f"offset {event_offset}: read {first}, expected {before} or {before + 1}")
        elif event_offset <= -LAG and first != before + 1:
            bench.error(f"offset {event_offset}: mark {-event_offset} cycles before the read "
                        f"not counted in it")
        elif event_offset > acknowledged and first != before:
            bench.error(f"offset {event_offset}: mark after the acknowledge counted in the read")
        if second != before + 1:
            bench.error(f"offset {event_offset}: counter {second} after the race, expected "
                        f"{before + 1}")
    bench.log.info("OUT_CONGESTED race, offset:marks in the read: %s", " ".join(outcomes))

    # Random marks beside every other event, then an exact read of every column
    bench.density = 0.4
    bench.burst_every = 20
    for _ in range(60):
        port = bench.rng.randrange(ports)
        await bench.check_counter(stat(port, offset))
    bench.density = 0.0
    bench.burst_every = 0
    await bench.quiet()
    for port in range(ports):
        await bench.check_counter(stat(port, offset), exact=True)
    counts = [bench.model.events[port]["OUT_CONGESTED"] for port in range(ports)]
    bench.log.info("OUT_CONGESTED counts per port %s", counts)
    bench.finish()
