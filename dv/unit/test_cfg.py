# Register block unit tests of port ganging

import cocotb
from cocotb.triggers import Timer

from unit_bench import Bench, get
from unit_defs import D, regs

LANES = regs.GANG_LANES
MAX_WAIT = 4
CLASSES = D["CLASSES"]
ADDR_W = D["XP_ADDR_W"]
SIZE_W = D["ROW_REGION_SIZE_W"]
THR_W = regs.COL_MODE_THR_MASK.bit_length() - regs.COL_MODE_THR_SHIFT
QUANTA_W = CLASSES * regs.QUANTUM_W


class GangRegisters:
    """The GANG shadow, its global commit and the switch, as software sees them."""

    def __init__(self, groups):
        self.mask = (1 << groups) - 1
        self.shadow = 0
        self.target = 0
        self.pending = 0
        self.active = 0

    def write(self, value, strobe):
        for lane in range(4):
            if (strobe >> lane) & 1:
                keep = ~(0xFF << (8 * lane))
                self.shadow = (self.shadow & keep) | (value & (0xFF << (8 * lane)))
        self.shadow &= self.mask

    def switch(self, groups):
        """Groups the unit switches; only pending ones take their target."""
        taken = groups & self.pending
        self.active = (self.active & ~taken) | (self.target & taken)
        self.pending &= ~taken
        return taken

    def commit(self):
        self.target = self.shadow
        self.pending = self.shadow ^ self.active

    def status(self):
        return (self.active << regs.GANG_STATUS_ACTIVE_SHIFT
                | self.pending << regs.GANG_STATUS_PENDING_SHIFT)

    def member(self, port):
        return bool((self.active >> (port // LANES)) & 1) and port % LANES != 0


class RowSetting:
    """Mode and region sizes of a row, with the bases the block must derive."""

    def __init__(self, mode, sizes):
        self.mode = mode
        self.sizes = sizes

    def region(self):
        return sum(size << (SIZE_W * cls) for cls, size in enumerate(self.sizes))

    def bases(self):
        total, bases = 0, 0
        for cls, size in enumerate(self.sizes):
            bases |= (total % (1 << ADDR_W)) << (ADDR_W * cls)
            total += size
        return bases


def random_row(rng):
    mode = rng.choice([regs.MODE_ONE, regs.MODE_TWO, regs.MODE_FOUR])
    used = {regs.MODE_ONE: 1, regs.MODE_TWO: 2, regs.MODE_FOUR: 4}[mode]
    sizes = [rng.randint(10, 32) if cls < used else 0 for cls in range(CLASSES)]
    return RowSetting(mode, sizes)


class CfgBench(Bench):

    def __init__(self, dut, seed, max_cycles):
        super().__init__(dut, seed, max_cycles)
        self.ports = int(dut.NUM_PORTS.value)
        self.groups = self.ports // LANES
        self.gangs = GangRegisters(self.groups)
        self.switch_next = 0
        self.samples = []

    async def reset(self):
        dut = self.dut
        dut.rst.value = 1
        for name in ("s_apb_paddr", "s_apb_psel", "s_apb_penable", "s_apb_pwrite",
                     "s_apb_pwdata", "s_apb_pprot", "ctl_row_apply", "ctl_gang_switch",
                     "s_fwd_ack", "s_fwd_rdata", "s_fwd_error"):
            getattr(dut, name).value = 0
        dut.s_apb_pstrb.value = 0xF
        for _ in range(8):
            await self.step()
        dut.rst.value = 0
        await self.step()

    async def tick(self):
        """One cycle, with a switch pulse driven for its edge if one is queued."""
        dut = self.dut
        dut.ctl_gang_switch.value = self.switch_next
        switched = self.switch_next
        self.switch_next = 0
        await self.step()
        dut.ctl_gang_switch.value = 0
        taken = self.gangs.switch(switched)
        self.samples.append((taken, get(dut.cfg_row_apply)))

    async def access(self, address, write=False, data=0, strobe=0xF, switch=0):
        """One APB transfer; switch is driven in the cycle the write takes effect."""
        dut = self.dut
        dut.s_apb_paddr.value = address
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_pwdata.value = data
        dut.s_apb_pstrb.value = strobe
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        await self.tick()
        dut.s_apb_penable.value = 1
        go_seen = False
        for _ in range(MAX_WAIT):
            await Timer(1, unit="ps")
            go_seen = go_seen or bool(get(dut.ctl_drain_go))
            if get(dut.s_apb_pready):
                rdata = get(dut.s_apb_prdata)
                error = get(dut.s_apb_pslverr)
                self.switch_next = switch
                await self.tick()
                dut.s_apb_psel.value = 0
                dut.s_apb_penable.value = 0
                self.go_seen = go_seen
                return rdata, error
            await self.tick()
        self.error(f"access {address:#06x}: no pready after {MAX_WAIT} cycles")
        return 0, 1

    async def read(self, address):
        value, error = await self.access(address)
        if error:
            self.error(f"read {address:#06x}: pslverr")
        return value

    async def write(self, address, data, strobe=0xF, switch=0):
        _, error = await self.access(address, True, data, strobe, switch)
        return error

    async def check_gang_state(self, what):
        model = self.gangs
        status = await self.read(regs.REG_GANG_STATUS)
        shadow = await self.read(regs.REG_GANG)
        pending = (await self.read(regs.REG_GLOBAL_PENDING)) & regs.GLOBAL_PENDING_GANG
        active = get(self.dut.cfg_gang_active)
        block = get(self.dut.cfg_gang_block)
        expected = (model.status(), model.shadow, regs.GLOBAL_PENDING_GANG if model.pending else 0,
                    model.active, model.pending)
        seen = (status, shadow, pending, active, block)
        if seen != expected:
            self.error(f"{what}: status, shadow, pending, active, block "
                       f"{[hex(value) for value in seen]}, expected "
                       f"{[hex(value) for value in expected]}")

    def check_applies(self):
        """A taken switch applies the group's four rows one cycle late and nothing else."""
        for (taken, _), (_, applies) in zip(self.samples, self.samples[1:]):
            expected = 0
            for group in range(self.groups):
                if (taken >> group) & 1:
                    expected |= ((1 << LANES) - 1) << (LANES * group)
            if applies != expected:
                self.error(f"row applies {applies:#x} after switches {taken:#x}, expected "
                           f"{expected:#x}")
                break
        self.samples = self.samples[-1:]


@cocotb.test()
async def test_gang_commit(dut):
    """GANG commits mark changing groups pending, a switch takes the target, a commit replaces it."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()
    model = bench.gangs
    await bench.check_gang_state("reset")

    counts = {"write": 0, "commit": 0, "switch": 0, "commit with switch": 0, "stray switch": 0}
    for step in range(150):
        choice = bench.rng.choice(list(counts))
        counts[choice] += 1
        groups = bench.rng.randrange(1 << bench.groups)
        if choice == "write":
            value = bench.rng.getrandbits(32)
            strobe = bench.rng.randrange(16)
            await bench.write(regs.REG_GANG, value, strobe)
            model.write(value, strobe)
        elif choice == "commit":
            await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
            model.commit()
        elif choice == "commit with switch":
            # The switch lands on the edge of the commit, so the commit sees the new state
            await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO, switch=groups)
            model.commit()
        elif choice == "switch":
            bench.switch_next = model.pending & (groups or model.pending)
            await bench.tick()
        else:
            bench.switch_next = ~model.pending & groups & model.mask
            await bench.tick()
        await bench.tick()
        await bench.check_gang_state(f"step {step}, {choice}")
        bench.check_applies()
        if step % 30 == 29:
            bench.log.info("commit: %d steps, state %#x, pending %#x, counts %s", step + 1,
                           model.active, model.pending, counts)
    bench.finish()


@cocotb.test()
async def test_gang_follow(dut):
    """Members of an active gang carry the leader's row and column settings, enables and status."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()
    ports = bench.ports
    rng = bench.rng
    rows = [RowSetting(regs.MODE_ONE, [D["XP_DEPTH"], 0, 0, 0]) for _ in range(ports)]
    epochs = [0] * ports
    drained = [0] * ports

    async def apply_rows(selected):
        bench.dut.ctl_row_apply.value = sum(1 << port for port in selected)
        await bench.tick()
        bench.dut.ctl_row_apply.value = 0
        await bench.tick()

    async def set_row(port, setting):
        await bench.write(regs.REG_ROW_MODE(port), setting.mode)
        await bench.write(regs.REG_ROW_REGION(port), setting.region())
        await bench.tick()
        await bench.write(regs.REG_ROW_COMMIT, regs.COMMIT_GO | port)

    # Give every row and column settings of its own
    columns = []
    for port in range(ports):
        rows[port] = random_row(rng)
        await set_row(port, rows[port])
        column = (rng.randrange(2), rng.randrange(1, 16),
                  [rng.randrange(1, 256) for _ in range(CLASSES)])
        columns.append(column)
        await bench.write(regs.REG_COL_MODE(port), column[0] << regs.COL_MODE_CT_SHIFT
                          | column[1] << regs.COL_MODE_THR_SHIFT)
        await bench.write(regs.REG_COL_QUANTA(port),
                          sum(quantum << (regs.QUANTUM_W * cls)
                              for cls, quantum in enumerate(column[2])))
        await bench.write(regs.REG_COL_COMMIT, regs.COMMIT_GO | port)
    await apply_rows(range(ports))
    for port in range(ports):
        epochs[port] ^= 1
        drained[port] = 1
    in_enable = rng.getrandbits(ports)
    out_enable = rng.getrandbits(ports)
    await bench.write(regs.REG_IN_ENABLE, in_enable)
    await bench.write(regs.REG_OUT_ENABLE, out_enable)
    await bench.tick()

    def source(port):
        return LANES * (port // LANES) if bench.gangs.member(port) else port

    async def check(what):
        dut = bench.dut
        outputs = {name: get(getattr(dut, name)) for name in
                   ("cfg_row_mode", "cfg_row_base", "cfg_row_size", "cfg_row_epoch",
                    "cfg_col_ct_enable", "cfg_col_ct_threshold", "cfg_col_quanta",
                    "cfg_in_enable", "cfg_out_enable")}
        wrong = []
        for port in range(ports):
            lead = source(port)
            row, column = rows[lead], columns[lead]
            expected = {
                "cfg_row_mode": (row.mode, D["MODE_W"]),
                "cfg_row_base": (row.bases(), CLASSES * ADDR_W),
                "cfg_row_size": (row.region(), CLASSES * D["XP_USED_W"]),
                "cfg_row_epoch": (epochs[lead], 1),
                "cfg_col_ct_enable": (column[0], 1),
                "cfg_col_ct_threshold": (column[1], THR_W),
                "cfg_col_quanta": (sum(quantum << (regs.QUANTUM_W * cls)
                                       for cls, quantum in enumerate(column[2])), QUANTA_W),
                "cfg_in_enable": ((in_enable >> lead) & 1, 1),
                "cfg_out_enable": ((out_enable >> lead) & 1, 1),
            }
            for name, (value, width) in expected.items():
                seen = (outputs[name] >> (port * width)) & ((1 << width) - 1)
                if seen != value:
                    wrong.append(f"{name}[{port}] {seen:#x} expected {value:#x}")
        reads = {
            regs.REG_ROW_EPOCH: sum(epochs[source(port)] << port for port in range(ports)),
            regs.REG_DRAIN_STATUS: sum(drained[source(port)] << port for port in range(ports)),
        }
        for address, value in reads.items():
            seen = await bench.read(address)
            if seen != value:
                wrong.append(f"read {address:#05x} {seen:#x} expected {value:#x}")
        if wrong:
            bench.error(f"{what}: {len(wrong)} wrong, first {wrong[:3]}")
        else:
            bench.log.info("follow: %s, every port as expected", what)

    await check("no gang")
    for group in range(bench.groups):
        leader = LANES * group
        members = list(range(leader + 1, leader + LANES))
        bench.gangs.write(1 << group, 0xF)
        bench.gangs.commit()
        await bench.write(regs.REG_GANG, 1 << group)
        await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        bench.samples = []
        bench.switch_next = 1 << group
        await bench.tick()
        await bench.tick()
        bench.check_applies()
        await check(f"group {group} ganged")

        # Apply new leader settings at a gang drain end, and ignore a member's own end
        rows[leader] = random_row(rng)
        await set_row(leader, rows[leader])
        pending = await bench.read(regs.REG_ROW_PENDING)
        expected = sum(1 << port for port in range(leader, leader + LANES))
        if (pending & expected) != expected:
            bench.error(f"group {group}: ROW_PENDING {pending:#x}, expected the leader's bit "
                        f"at all four rows {expected:#x}")
        await apply_rows([leader] + members)
        epochs[leader] ^= 1
        await check(f"group {group} after a gang drain")

        # Split the gang and expect the members' own settings back
        bench.gangs.write(0, 0xF)
        bench.gangs.commit()
        await bench.write(regs.REG_GANG, 0)
        await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        bench.samples = []
        bench.switch_next = 1 << group
        await bench.tick()
        await bench.tick()
        bench.check_applies()
        await check(f"group {group} split")
    bench.finish()


@cocotb.test()
async def test_gang_drain_refused(dut):
    """A drain command naming a member row of an active gang is refused; the leader's is taken."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()
    group = bench.rng.randrange(bench.groups)
    leader = LANES * group
    await bench.write(regs.REG_GANG, 1 << group)
    await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    bench.gangs.write(1 << group, 0xF)
    bench.gangs.commit()

    for ganged in (False, True):
        if ganged:
            bench.switch_next = 1 << group
            await bench.tick()
            await bench.tick()
        for port in range(leader, leader + LANES):
            for command in (regs.DRAIN_GO, regs.DRAIN_GO | regs.DRAIN_RESUME):
                error = await bench.write(regs.REG_DRAIN_CTRL, command | port)
                refused = ganged and port != leader
                if error != int(refused) or bench.go_seen == refused:
                    bench.error(f"drain command {command | port:#x} with the group "
                                f"{'ganged' if ganged else 'not ganged'}: pslverr {error}, "
                                f"command {'sent' if bench.go_seen else 'not sent'}")
        bench.log.info("refused: drain commands to group %d checked %s", group,
                       "ganged" if ganged else "before the switch")
    bench.finish()


class PlaneRegisters:
    """PLANE_ID and STAMP_CTRL shadows and the settings GLOBAL_COMMIT makes active."""

    FIELDS = {
        regs.REG_PLANE_ID: regs.PLANE_ID_MASK << regs.PLANE_ID_SHIFT | regs.PLANE_CHECK,
        regs.REG_STAMP_CTRL: regs.STAMP_SOURCE | regs.STAMP_RESIDENCE,
    }

    def __init__(self):
        self.shadow = {regs.REG_PLANE_ID: regs.PLANE_ID_RESET,
                       regs.REG_STAMP_CTRL: regs.STAMP_CTRL_RESET}
        self.active = dict(self.shadow)

    def write(self, address, value, strobe):
        mask = 0
        for lane in range(4):
            if (strobe >> lane) & 1:
                mask |= 0xFF << (8 * lane)
        mask &= self.FIELDS[address]
        self.shadow[address] = (self.shadow[address] & ~mask) | (value & mask)

    def commit(self):
        self.active = dict(self.shadow)

    def outputs(self):
        plane = self.active[regs.REG_PLANE_ID]
        stamp = self.active[regs.REG_STAMP_CTRL]
        return ((plane & regs.PLANE_ID_MASK) >> regs.PLANE_ID_SHIFT,
                int(bool(plane & regs.PLANE_CHECK)), int(bool(stamp & regs.STAMP_SOURCE)),
                int(bool(stamp & regs.STAMP_RESIDENCE)))


def plane_outputs(dut):
    return (get(dut.cfg_plane_id), get(dut.cfg_plane_check), get(dut.cfg_stamp_source),
            get(dut.cfg_stamp_residence))


@cocotb.test()
async def test_plane_registers(dut):
    """PLANE_ID and STAMP_CTRL read back their shadow and act only after GLOBAL_COMMIT."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()
    model = PlaneRegisters()

    async def check(what):
        for address in model.FIELDS:
            value = await bench.read(address)
            if value != model.shadow[address]:
                bench.error(f"{what}: {address:#05x} reads {value:#x}, expected "
                            f"{model.shadow[address]:#x}")
        seen = plane_outputs(dut)
        if seen != model.outputs():
            bench.error(f"{what}: plane id, check and stamps {seen}, expected {model.outputs()}")
        pending = await bench.read(regs.REG_GLOBAL_PENDING)
        if pending & 1:
            bench.error(f"{what}: GLOBAL_PENDING bit 0 reads 1")

    await check("reset")

    # Fill every bit, reserved ones included, and clear them again
    for value in (0xFFFFFFFF, 0):
        for address in model.FIELDS:
            if await bench.write(address, value):
                bench.error(f"write {address:#05x}: pslverr")
            model.write(address, value, 0xF)
        await check(f"shadow {value:#x} before the commit")
        await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        model.commit()
        await check(f"shadow {value:#x} after the commit")

    # A commit word without go commits nothing
    counts = {"write": 0, "commit": 0, "no go": 0}
    for step in range(200):
        choice = bench.rng.choice(list(counts))
        counts[choice] += 1
        if choice == "write":
            address = bench.rng.choice(list(model.FIELDS))
            value = bench.rng.getrandbits(32)
            strobe = bench.rng.randrange(16)
            await bench.write(address, value, strobe)
            model.write(address, value, strobe)
        elif choice == "commit":
            await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
            model.commit()
        else:
            await bench.write(regs.REG_GLOBAL_COMMIT, bench.rng.getrandbits(31))
        await check(f"step {step}, {choice}")
        if step % 50 == 49:
            bench.log.info("plane registers: %d steps, counts %s", step + 1, counts)

    # The active settings change on the edge of the commit write
    await bench.write(regs.REG_PLANE_ID, 2 | regs.PLANE_CHECK)
    await bench.write(regs.REG_STAMP_CTRL, regs.STAMP_SOURCE | regs.STAMP_RESIDENCE)
    model.write(regs.REG_PLANE_ID, 2 | regs.PLANE_CHECK, 0xF)
    model.write(regs.REG_STAMP_CTRL, regs.STAMP_SOURCE | regs.STAMP_RESIDENCE, 0xF)
    before = model.outputs()
    await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    model.commit()
    seen = plane_outputs(dut)
    if seen != model.outputs() or seen == before:
        bench.error(f"first cycle after the commit: {seen}, expected {model.outputs()}")
    await check("final commit")
    bench.finish()


@cocotb.test()
async def test_residence_commit(dut):
    """STAMP_CTRL bit 1 is a shadow that only GLOBAL_COMMIT with go makes active."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()
    model = PlaneRegisters()

    async def check(what, idle=0):
        shadow = await bench.read(regs.REG_STAMP_CTRL)
        pending = await bench.read(regs.REG_GLOBAL_PENDING)
        for _ in range(idle):
            await bench.tick()
            if plane_outputs(dut) != model.outputs():
                break
        seen = plane_outputs(dut)
        if shadow != model.shadow[regs.REG_STAMP_CTRL] or seen != model.outputs():
            bench.error(f"{what}: STAMP_CTRL reads {shadow:#x} and drives {seen}, expected "
                        f"{model.shadow[regs.REG_STAMP_CTRL]:#x} and {model.outputs()}")
        if pending & 1:
            bench.error(f"{what}: GLOBAL_PENDING bit 0 reads 1")
        bench.log.info("residence: %s, shadow %#x, residence output %d", what, shadow, seen[3])

    await check("reset")

    # Write each bit alone, then with byte strobes that miss it
    steps = (
        ("residence written", regs.STAMP_RESIDENCE, 0xF),
        ("source written", regs.STAMP_SOURCE, 0xF),
        ("both written", regs.STAMP_SOURCE | regs.STAMP_RESIDENCE, 0xF),
        ("cleared without strobes", 0, 0x0),
        ("cleared with the upper strobes", 0, 0xE),
        ("residence cleared", regs.STAMP_SOURCE, 0x1),
        ("reserved bits written", 0xFFFF_FFFC, 0xF),
        ("residence set again", regs.STAMP_RESIDENCE, 0x1),
    )
    for what, value, strobe in steps:
        before = plane_outputs(dut)
        await bench.write(regs.REG_STAMP_CTRL, value, strobe)
        model.write(regs.REG_STAMP_CTRL, value, strobe)
        await check(what + ", no commit", idle=20)
        if plane_outputs(dut) != before:
            bench.error(f"{what}: outputs moved from {before} without a commit")
        await bench.write(regs.REG_GLOBAL_COMMIT, bench.rng.getrandbits(31))
        await check(what + ", commit word without go")
        await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        model.commit()
        await check(what + ", committed")

    # Leave the active bit alone while the shadow changes twice
    await bench.write(regs.REG_STAMP_CTRL, 0)
    model.write(regs.REG_STAMP_CTRL, 0, 0xF)
    await bench.write(regs.REG_STAMP_CTRL, regs.STAMP_RESIDENCE)
    model.write(regs.REG_STAMP_CTRL, regs.STAMP_RESIDENCE, 0xF)
    await check("shadow rewritten before the commit", idle=10)
    bench.finish()


@cocotb.test()
async def test_gang_split_commit(dut):
    """A split applies the held commits of the member rows, the leader's stays pending."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED, 20000)
    await bench.start()
    await bench.reset()
    rng = bench.rng
    dut = bench.dut
    group = rng.randrange(bench.groups)
    leader = LANES * group
    rows = list(range(leader, leader + LANES))
    held, broken, merged = rows[1:]
    bits = sum(1 << row for row in rows)

    async def commit_row(row, setting, switch=0):
        await bench.write(regs.REG_ROW_MODE(row), setting.mode)
        await bench.write(regs.REG_ROW_REGION(row), setting.region())
        await bench.tick()
        await bench.write(regs.REG_ROW_COMMIT, regs.COMMIT_GO | row, switch=switch)

    async def gang_switch(value):
        bench.gangs.write(value, 0xF)
        bench.gangs.commit()
        await bench.write(regs.REG_GANG, value)
        await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)

    # Give every row of the group settings of its own through a drain end
    active = {}
    for row in rows:
        active[row] = random_row(rng)
        await commit_row(row, active[row])
    dut.ctl_row_apply.value = bits
    await bench.tick()
    dut.ctl_row_apply.value = 0
    await bench.tick()
    epochs = await bench.read(regs.REG_ROW_EPOCH) & bits
    if epochs != bits:
        bench.error(f"ROW_EPOCH bits {epochs:#x} after the drain end, expected {bits:#x}")

    # Gang the group and commit the leader and two members
    await gang_switch(1 << group)
    bench.switch_next = 1 << group
    await bench.tick()
    await bench.tick()
    committed = {row: random_row(rng) for row in rows}
    for row in (leader, held, broken):
        await commit_row(row, committed[row])
    await bench.write(regs.REG_ROW_MODE(broken), 3)
    pending = await bench.read(regs.REG_ROW_PENDING) & bits
    errors = await bench.read(regs.REG_COMMIT_ERROR) & bits
    if (pending, errors) != (bits, 0):
        bench.error(f"ganged: ROW_PENDING {pending:#x} and COMMIT_ERROR {errors:#x}, expected "
                    f"{bits:#x} and 0")

    # Split with a commit of the last member in the cycle of the switch
    await gang_switch(0)
    bench.samples = []
    await commit_row(merged, committed[merged], switch=1 << group)
    await bench.tick()
    bench.check_applies()
    for row in (held, merged):
        active[row] = committed[row]
    want = {
        "ROW_PENDING": (regs.REG_ROW_PENDING, 1 << leader),
        "COMMIT_ERROR": (regs.REG_COMMIT_ERROR, 1 << broken),
        "ROW_EPOCH": (regs.REG_ROW_EPOCH, bits),
        "GANG_STATUS": (regs.REG_GANG_STATUS, None),
    }
    for name, (address, value) in want.items():
        seen = await bench.read(address)
        if value is None:
            if seen != bench.gangs.status():
                bench.error(f"split: GANG_STATUS {seen:#x}, expected {bench.gangs.status():#x}")
        elif seen & bits != value:
            bench.error(f"split: {name} bits {seen & bits:#x}, expected {value:#x}")
    for row in rows:
        setting = active[row]
        seen = ((get(dut.cfg_row_mode) >> (row * D["MODE_W"])) & ((1 << D["MODE_W"]) - 1),
                (get(dut.cfg_row_base) >> (row * CLASSES * ADDR_W)) & ((1 << CLASSES * ADDR_W) - 1),
                (get(dut.cfg_row_size) >> (row * CLASSES * D["XP_USED_W"]))
                & ((1 << CLASSES * D["XP_USED_W"]) - 1),
                (get(dut.cfg_row_epoch) >> row) & 1)
        expected = (setting.mode, setting.bases(), setting.region(), 1)
        if seen != expected:
            bench.error(f"split: row {row} drives mode, bases, sizes, epoch "
                        f"{[hex(value) for value in seen]}, expected "
                        f"{[hex(value) for value in expected]}")
    bench.log.info("split: rows %d and %d applied at the split, row %d refused, leader %d "
                   "pending", held, merged, broken, leader)
    bench.finish()


# Column marking settings

MARK_BASE = D["REG_COL_MARK_BASE"]
MARK_STRIDE = D["REG_COL_MARK_STRIDE"]
MARK_THR_W = D["MARK_THR_W"]
MARK_THR_STRIDE = D["MARK_THR_STRIDE"]
MARK_THRS_W = D["MARK_THRS_W"]
MARK_ENABLE = 1 << D["MARK_ENABLE"]
MARK_FIELDS = MARK_ENABLE | sum(((1 << MARK_THR_W) - 1) << (MARK_THR_STRIDE * cls)
                                for cls in range(CLASSES))
# Core cycles after the commit write completes by which a crosspoint must judge with the
# new setting, so the register block's outputs can take no longer
MARK_APPLY_BOUND = 5


def col_mark(column):
    return MARK_BASE + MARK_STRIDE * column


def byte_merge(old, value, strobe):
    for lane in range(4):
        if (strobe >> lane) & 1:
            old = (old & ~(0xFF << (8 * lane))) | (value & (0xFF << (8 * lane)))
    return old


class ColumnMarks:
    """COL_MARK shadows, the settings COL_COMMIT applies, and the refusal of a zero quantum."""

    def __init__(self, ports):
        self.ports = ports
        self.shadow = [0] * ports
        self.active = [0] * ports
        self.quanta = [regs.COL_QUANTA_RESET] * ports

    def write(self, column, value, strobe):
        self.shadow[column] = byte_merge(self.shadow[column], value, strobe) & MARK_FIELDS

    def write_quanta(self, column, value, strobe):
        self.quanta[column] = byte_merge(self.quanta[column], value, strobe)

    def refused(self, column):
        return any(((self.quanta[column] >> (regs.QUANTUM_W * cls)) & 0xFF) == 0
                   for cls in range(1, CLASSES))

    def commit_word(self, value, strobe):
        """Apply a COL_COMMIT write and return the pslverr it must give."""
        if not (strobe >> 3) & 1 or not value & regs.COMMIT_GO:
            return 0
        column = value & regs.COMMIT_INDEX_MASK if strobe & 1 else 0
        if column >= self.ports or self.refused(column):
            return 1
        self.active[column] = self.shadow[column]
        return 0

    def outputs(self, gangs=None):
        enable, thresholds = 0, 0
        for port in range(self.ports):
            source = LANES * (port // LANES) if gangs is not None and gangs.member(port) else port
            value = self.active[source]
            enable |= int(bool(value & MARK_ENABLE)) << port
            fields = sum(((value >> (MARK_THR_STRIDE * cls)) & ((1 << MARK_THR_W) - 1))
                         << (MARK_THR_W * cls) for cls in range(CLASSES))
            thresholds |= fields << (MARK_THRS_W * port)
        return enable, thresholds


def mark_outputs(dut):
    return get(dut.cfg_col_mark_enable), get(dut.cfg_col_mark_threshold)


def random_mark(rng):
    """A COL_MARK word with thresholds around the useful range and the enable at random."""
    value = rng.getrandbits(32)
    for cls in range(CLASSES):
        if rng.random() < 0.5:
            value &= ~(0xFF << (MARK_THR_STRIDE * cls))
            value |= rng.randrange(18) << (MARK_THR_STRIDE * cls)
    return value


async def check_marks(bench, model, what, settle=MARK_APPLY_BOUND + 1):
    """Read every COL_MARK back and compare the outputs once any commit has settled."""
    wrong = []
    for column in range(bench.ports):
        value, error = await bench.access(col_mark(column))
        if error or value != model.shadow[column]:
            wrong.append(f"COL_MARK({column}) reads {value:#010x} error {error}, expected "
                         f"{model.shadow[column]:#010x}")
    for _ in range(settle):
        await bench.tick()
    seen = mark_outputs(bench.dut)
    expected = model.outputs(bench.gangs)
    if seen != expected:
        wrong.append(f"outputs enable {seen[0]:#x} thresholds {seen[1]:#x}, expected "
                     f"{expected[0]:#x} {expected[1]:#x}")
    if wrong:
        bench.error(f"{what}: {len(wrong)} wrong, first {wrong[:2]}")


@cocotb.test()
async def test_col_mark_registers(dut):
    """COL_MARK keeps its fields by byte and reaches the column only through COL_COMMIT."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED + 20, 40000)
    await bench.start()
    await bench.reset()
    rng = bench.rng
    model = ColumnMarks(bench.ports)
    await check_marks(bench, model, "reset")

    # Set every bit, reserved ones included, then commit each column
    for column in range(bench.ports):
        if await bench.write(col_mark(column), 0xFFFF_FFFF):
            bench.error(f"write COL_MARK({column}): pslverr")
        model.write(column, 0xFFFF_FFFF, 0xF)
    await check_marks(bench, model, "all ones before the commit")
    for column in range(bench.ports):
        await bench.write(regs.REG_COL_COMMIT, regs.COMMIT_GO | column)
        model.commit_word(regs.COMMIT_GO | column, 0xF)
    await check_marks(bench, model, "all ones committed")

    # Random shadow writes, quanta and commits with random strobes
    counts = {"mark": 0, "quanta": 0, "commit": 0, "commit strobes": 0}
    for step in range(200):
        choice = rng.choice(list(counts))
        counts[choice] += 1
        column = rng.randrange(bench.ports)
        strobe = rng.randrange(16) if rng.random() < 0.4 else 0xF
        if choice == "mark":
            value = random_mark(rng)
            if await bench.write(col_mark(column), value, strobe):
                bench.error(f"step {step}: write COL_MARK({column}) pslverr")
            model.write(column, value, strobe)
        elif choice == "quanta":
            value = rng.getrandbits(32)
            if rng.random() < 0.3:
                value &= ~(0xFF << (8 * rng.randrange(CLASSES)))
            await bench.write(regs.REG_COL_QUANTA(column), value, strobe)
            model.write_quanta(column, value, strobe)
        else:
            value = regs.COMMIT_GO | column
            if choice == "commit strobes":
                value = rng.getrandbits(32) & ~regs.COMMIT_INDEX_MASK | \
                    rng.randrange(bench.ports + 2)
            else:
                strobe = 0xF
            error = await bench.write(regs.REG_COL_COMMIT, value, strobe)
            expected = model.commit_word(value, strobe)
            if error != expected:
                bench.error(f"step {step}: COL_COMMIT {value:#010x} strobes {strobe:#x} gave "
                            f"pslverr {error}, expected {expected}")
        if step % 4 == 3:
            await check_marks(bench, model, f"step {step}, {choice}")
        if step % 50 == 49:
            bench.log.info("COL_MARK: %d steps, counts %s", step + 1, counts)
    await check_marks(bench, model, "end of the random steps")
    bench.finish()


@cocotb.test()
async def test_col_mark_unmapped(dut):
    """COL_MARK of a column past the ports and unaligned addresses answer with pslverr."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED + 21, 20000)
    await bench.start()
    await bench.reset()
    model = ColumnMarks(bench.ports)
    for column in range(bench.ports):
        value = random_mark(bench.rng)
        await bench.write(col_mark(column), value)
        model.write(column, value, 0xF)
    addresses = [col_mark(column) for column in range(bench.ports, 32)]
    addresses += [col_mark(0) + 1, col_mark(0) + 2, col_mark(bench.ports - 1) + 3, col_mark(32)]
    for address in addresses:
        _, write_error = await bench.access(address, True, 0xFFFF_FFFF)
        value, read_error = await bench.access(address)
        bench.log.info("unmapped %#06x: write error %d, read error %d data %#x", address,
                       write_error, read_error, value)
        if not write_error or not read_error or value:
            bench.error(f"unmapped {address:#06x}: write error {write_error}, read error "
                        f"{read_error}, data {value:#x}")
    await check_marks(bench, model, "after the unmapped writes")
    bench.finish()


async def commit_and_watch(bench, column, cycles=8):
    """Write COL_COMMIT and sample the marking outputs in the cycle the write completes and
    each cycle after it. Returns the pslverr and the samples, index 0 for the completing
    cycle."""
    dut = bench.dut
    dut.s_apb_paddr.value = regs.REG_COL_COMMIT
    dut.s_apb_pwrite.value = 1
    dut.s_apb_pwdata.value = regs.COMMIT_GO | column
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await bench.tick()
    dut.s_apb_penable.value = 1
    await Timer(1, unit="ps")
    if not get(dut.s_apb_pready):
        bench.error("COL_COMMIT write took a wait state")
    error = get(dut.s_apb_pslverr)
    samples = [mark_outputs(dut)]
    await bench.tick()
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    for _ in range(cycles):
        samples.append(mark_outputs(dut))
        await bench.tick()
    return error, samples


@cocotb.test()
async def test_col_mark_commit_latency(dut):
    """A column commit moves the marking outputs once, within the bound, and a refused one never."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED + 22, 20000)
    await bench.start()
    await bench.reset()
    rng = bench.rng
    model = ColumnMarks(bench.ports)
    latencies = set()
    for trial in range(12):
        column = rng.randrange(bench.ports)
        value = random_mark(rng) | (MARK_ENABLE if trial % 2 else 0)
        while value & MARK_FIELDS == model.active[column]:
            value = random_mark(rng)
        await bench.write(col_mark(column), value)
        model.write(column, value, 0xF)
        before = model.outputs()

        # A shadow write alone changes nothing
        for _ in range(10):
            await bench.tick()
            if mark_outputs(dut) != before:
                bench.error(f"trial {trial}: outputs moved after a COL_MARK write alone")
                break

        error, samples = await commit_and_watch(bench, column)
        model.commit_word(regs.COMMIT_GO | column, 0xF)
        after = model.outputs()
        changed = [index for index, sample in enumerate(samples) if sample != before]
        latency = changed[0] if changed else None
        latencies.add(latency)
        if error:
            bench.error(f"trial {trial}: COL_COMMIT of column {column} gave pslverr")
        if latency is None or not 1 <= latency <= MARK_APPLY_BOUND:
            bench.error(f"trial {trial}: outputs changed in cycle {latency} after the commit, "
                        f"expected between 1 and {MARK_APPLY_BOUND}")
        elif any(sample != after for sample in samples[latency:]):
            bench.error(f"trial {trial}: outputs did not move straight to the new setting: "
                        f"{samples}")
    bench.log.info("COL_MARK commit: outputs change in cycle %s after the completing cycle",
                   sorted(latency for latency in latencies if latency is not None))

    # A commit refused for a zero quantum applies no marking setting
    for cls in range(1, CLASSES):
        column = rng.randrange(bench.ports)
        quanta = 0x2828_2828 & ~(0xFF << (regs.QUANTUM_W * cls))
        await bench.write(regs.REG_COL_QUANTA(column), quanta)
        model.write_quanta(column, quanta, 0xF)
        value = model.active[column] ^ MARK_ENABLE ^ 0x0101_0101
        await bench.write(col_mark(column), value)
        model.write(column, value, 0xF)
        before = mark_outputs(dut)
        quanta_before = get(dut.cfg_col_quanta)
        error, samples = await commit_and_watch(bench, column)
        expected = model.commit_word(regs.COMMIT_GO | column, 0xF)
        if not error or not expected:
            bench.error(f"class {cls} quantum 0: COL_COMMIT pslverr {error}, model {expected}")
        if any(sample != before for sample in samples) or get(dut.cfg_col_quanta) != quanta_before:
            bench.error(f"class {cls} quantum 0: settings moved after a refused commit")

        # The column takes the shadow once the quantum is back
        await bench.write(regs.REG_COL_QUANTA(column), 0x2828_2800)
        model.write_quanta(column, 0x2828_2800, 0xF)
        error = await bench.write(regs.REG_COL_COMMIT, regs.COMMIT_GO | column)
        if error or model.commit_word(regs.COMMIT_GO | column, 0xF):
            bench.error(f"class {cls}: commit with class 0 quantum 0 refused")
        await check_marks(bench, model, f"commit after the class {cls} refusal")
    bench.log.info("COL_MARK: commits refused for a zero quantum of classes 1 to 3 apply nothing")
    bench.finish()


@cocotb.test()
async def test_col_mark_gang(dut):
    """The columns of an output gang carry the leader's applied COL_MARK, and their own after
    the split."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED + 23, 30000)
    await bench.start()
    await bench.reset()
    rng = bench.rng
    model = ColumnMarks(bench.ports)

    async def set_column(column):
        value = random_mark(rng)
        await bench.write(col_mark(column), value)
        model.write(column, value, 0xF)
        await bench.write(regs.REG_COL_COMMIT, regs.COMMIT_GO | column)
        model.commit_word(regs.COMMIT_GO | column, 0xF)

    async def gang_switch(value, group):
        bench.gangs.write(value, 0xF)
        bench.gangs.commit()
        await bench.write(regs.REG_GANG, value)
        await bench.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
        bench.switch_next = 1 << group
        await bench.tick()
        await bench.tick()

    for column in range(bench.ports):
        await set_column(column)
    await check_marks(bench, model, "own settings")
    for group in range(bench.groups):
        leader = LANES * group
        await gang_switch(bench.gangs.active | 1 << group, group)
        await check_marks(bench, model, f"group {group} ganged")

        # A leader commit reaches every lane, a member's own commit none
        await set_column(leader)
        await check_marks(bench, model, f"group {group}, leader committed")
        for member in range(leader + 1, leader + LANES):
            await set_column(member)
        await check_marks(bench, model, f"group {group}, members committed")

        # A leader shadow write alone reaches no lane
        value = model.shadow[leader] ^ MARK_ENABLE
        await bench.write(col_mark(leader), value)
        model.write(leader, value, 0xF)
        await check_marks(bench, model, f"group {group}, leader written without a commit")

        await gang_switch(bench.gangs.active & ~(1 << group), group)
        await check_marks(bench, model, f"group {group} split")
    bench.finish()


# Reset values of the column registers in the register map
COL_MODE_RESET = 0x0000_0010
COL_QUANTA_RESET = 0x2828_2828
COL_MARK_RESET = 0x0000_0000
RESET_WATCH = 2 * MARK_APPLY_BOUND


def column_outputs(mode, quanta, mark):
    """Active column settings that register words give, as field and width per output."""
    thresholds = sum(((mark >> (MARK_THR_STRIDE * cls)) & ((1 << MARK_THR_W) - 1))
                     << (MARK_THR_W * cls) for cls in range(CLASSES))
    return {
        "cfg_col_ct_enable": ((mode >> regs.COL_MODE_CT_SHIFT) & 1, 1),
        "cfg_col_ct_threshold": ((mode & regs.COL_MODE_THR_MASK) >> regs.COL_MODE_THR_SHIFT,
                                 THR_W),
        "cfg_col_quanta": (quanta, QUANTA_W),
        "cfg_col_mark_enable": (int(bool(mark & MARK_ENABLE)), 1),
        "cfg_col_mark_threshold": (thresholds, MARK_THRS_W),
    }


def wrong_outputs(bench, expected):
    wrong = []
    for name, (value, width) in expected.items():
        seen = get(getattr(bench.dut, name))
        for port in range(bench.ports):
            field = (seen >> (port * width)) & ((1 << width) - 1)
            if field != value:
                wrong.append(f"{name}[{port}] {field:#x} expected {value:#x}")
    return wrong


async def check_reset_columns(bench, what):
    """Watch the column outputs for some cycles with no access, then read the shadows back."""
    expected = column_outputs(COL_MODE_RESET, COL_QUANTA_RESET, COL_MARK_RESET)
    for cycle in range(RESET_WATCH):
        wrong = wrong_outputs(bench, expected)
        if wrong:
            bench.error(f"{what}, cycle {cycle} after the reset: {len(wrong)} wrong, "
                        f"first {wrong[:3]}")
            break
        await bench.tick()
    for column in range(bench.ports):
        for address, value in ((regs.REG_COL_MODE(column), COL_MODE_RESET),
                               (regs.REG_COL_QUANTA(column), COL_QUANTA_RESET),
                               (col_mark(column), COL_MARK_RESET)):
            seen = await bench.read(address)
            if seen != value:
                bench.error(f"{what}: {address:#05x} reads {seen:#010x}, expected {value:#010x}")
    wrong = wrong_outputs(bench, expected)
    if wrong:
        bench.error(f"{what}, after the reads: {len(wrong)} wrong, first {wrong[:3]}")
    bench.log.info("reset columns: %s checked for %d cycles and read back", what, RESET_WATCH)


@cocotb.test()
async def test_col_reset_settings(dut):
    """A core reset gives every column the reset values of its registers, before any commit."""
    bench = CfgBench(dut, cocotb.RANDOM_SEED + 30, 20000)
    await bench.start()
    await bench.reset()
    await check_reset_columns(bench, "first reset")

    # Commit every field set, so the next reset has all to clear
    mode = 1 << regs.COL_MODE_CT_SHIFT | regs.COL_MODE_THR_MASK
    quanta = 0xFFFF_FFFF
    mark = MARK_FIELDS
    for column in range(bench.ports):
        await bench.write(regs.REG_COL_MODE(column), mode)
        await bench.write(regs.REG_COL_QUANTA(column), quanta)
        await bench.write(col_mark(column), mark)
        if await bench.write(regs.REG_COL_COMMIT, regs.COMMIT_GO | column):
            bench.error(f"COL_COMMIT of column {column}: pslverr")
    for _ in range(MARK_APPLY_BOUND + 1):
        await bench.tick()
    wrong = wrong_outputs(bench, column_outputs(mode, quanta, mark))
    if wrong:
        bench.error(f"every field committed: {len(wrong)} wrong, first {wrong[:3]}")
    bench.log.info("reset columns: every field committed on %d columns", bench.ports)

    await bench.reset()
    await check_reset_columns(bench, "reset after the commits")
    bench.finish()
