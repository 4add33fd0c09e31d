"""Register map at the APB port."""

from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from drain import command, commit_command
from fabric_env import CORE_PERIOD_PS, LINK_PERIOD_PS, FabricEnv
from mcq_defs import MAX_BYTES, MIN_BYTES, MODE_FOUR
from mcq_regs import regs
from model import DROP_ERROR, DROP_MARKED
from stats_model import SETTLE
from test_resets import restart_adapters

# Access types of the register table
RO, RW, SH, WO, W1C = "RO", "RW", "SH", "WO", "W1C"
ALL_ONES = 0xFFFF_FFFF

# Identification and reset values as the Registers table gives them
ID_VALUE = 0x4D43_5101
PARAM_RESET = {4: 0x0000_8004, 32: 0x0000_8020}
ENABLE_RESET = {4: 0x0000_000F, 32: 0xFFFF_FFFF}
XP_WORDS = 128

# Ports of a group, which GANG and GANG_STATUS name by one bit each
GANG_LANES = 4

# Global registers: offset, type, reset, fields (None for one bit per port or group)
GLOBALS = {
    "ID": (0x000, RO, ID_VALUE, ALL_ONES),
    "PARAM": (0x004, RO, None, 0x00FF_FFFF),
    "IN_ENABLE": (0x010, RW, None, None),
    "OUT_ENABLE": (0x014, RW, None, None),
    "HOL_TIMEOUT": (0x018, SH, 0, 0x0000_FFFF),
    "GLOBAL_COMMIT": (0x01C, WO, 0, 0x8000_0000),
    "INT_STATUS": (0x020, W1C, 0, 0x0000_00FF),
    "INT_ENABLE": (0x024, RW, 0, 0x0000_00FF),
    "INT_SET": (0x028, WO, 0, 0x0000_00FF),
    "ROW_COMMIT": (0x030, WO, 0, 0x8000_001F),
    "COL_COMMIT": (0x034, WO, 0, 0x8000_001F),
    "ROW_PENDING": (0x038, RO, 0, None),
    "COL_PENDING": (0x03C, RO, 0, None),
    "DRAIN_CTRL": (0x040, WO, 0, 0xC000_011F),
    "DRAIN_STATUS": (0x044, RO, 0, None),
    "GLOBAL_PENDING": (0x048, RO, 0, 0x0000_0003),
    "COMMIT_ERROR": (0x04C, W1C, 0, None),
    "ECC_INJECT": (0x050, RW, 0, 0x1F | 0x1F << 8 | 0x3 << 16 | 0x3 << 20 | 1 << 24 | 1 << 31),
    "ROW_EPOCH": (0x054, RO, 0, None),
    "GANG": (0x058, SH, 0, None),
    "GANG_STATUS": (0x05C, RO, 0, None),
    "PLANE_ID": (0x060, SH, 0, 0x0000_0103),
    "STAMP_CTRL": (0x064, SH, 0, 0x0000_0003),
    "ECC_CORR": (0x800, RO, 0, ALL_ONES),
    "ECC_UNCORR": (0x804, RO, 0, ALL_ONES),
    "CREDIT_VIOL": (0x808, RO, 0, ALL_ONES),
    "PROTO_ERRORS": (0x80C, RO, 0, ALL_ONES),
}

# Row and column registers at a stride of 8: offset, type, reset, fields
ROW_STRIDE = 8
ROWS = {
    "ROW_MODE": (0x100, SH, 0x0000_0000, 0x0000_0003),
    "ROW_REGION": (0x104, SH, 0x0000_0080, ALL_ONES),
}
COLUMN_STRIDE = 8
COLUMNS = {
    "COL_MODE": (0x200, SH, 0x0000_0010, 0x0000_00F1),
    "COL_QUANTA": (0x204, SH, 0x2828_2828, ALL_ONES),
}

# Column marking registers at a stride of 4
MARK_STRIDE = 4
MARKS = {
    "COL_MARK": (0x300, SH, 0x0000_0000, 0x9F1F_1F1F),
}

# Statistics of port p at 0x1000 + 256p, class counters at a stride of 32
STAT_BASE = 0x1000
STAT_STRIDE = 256
CLASS_STRIDE = 32
CLASSES = 4
CLASS_COUNTERS = {"IN_PKTS": 0x00, "IN_BYTES_LO": 0x04, "IN_BYTES_HI": 0x08, "OUT_PKTS": 0x0C,
                  "OUT_BYTES_LO": 0x10, "OUT_BYTES_HI": 0x14}
PORT_COUNTERS = {
    "IN_PROTO": 0x80, "IN_DISABLED": 0x84, "IN_MARKED": 0x88, "IN_CREDIT_VIOL": 0x8C,
    "IN_LINK_LOSS": 0x90, "IN_LENGTH": 0x94, "OUT_DISC_MARKED": 0x98, "OUT_DISC_ERRORED": 0x9C,
    "OUT_DISC_TIMEOUT": 0xA0, "OUT_DISC_DISABLED": 0xA4, "OUT_DISC_DRAIN": 0xA8,
    "OUT_POISONED": 0xAC, "MAX_RES": 0xB0, "ECC_DATA_CORR": 0xB4, "ECC_DATA_UNCORR": 0xB8,
    "ECC_DESC_CORR": 0xBC, "ECC_DESC_UNCORR": 0xC0, "IN_PLANE": 0xC4, "OUT_CONGESTED": 0xC8,
}

# Fields and codes of the register descriptions
FIELDS = {
    "PARAM_PORTS": (0, 0x0000_00FF),
    "PARAM_XP_WORDS": (8, 0x00FF_FF00),
    "HOL_TIMEOUT": (0, 0x0000_FFFF),
    "COMMIT_INDEX": (0, 0x0000_001F),
    "DRAIN_INDEX": (0, 0x0000_001F),
    "ROW_MODE": (0, 0x0000_0003),
    "COL_MODE_CT": (0, 0x0000_0001),
    "COL_MODE_THR": (4, 0x0000_00F0),
    "INJECT_ROW": (0, 0x0000_001F),
    "INJECT_COL": (8, 0x0000_1F00),
    "INJECT_TARGET": (16, 0x0003_0000),
    "INJECT_LANE": (20, 0x0030_0000),
    "STAT_MAX_RES": (0, 0x0000_FFFF),
    "GANG_STATUS_ACTIVE": (0, 0x0000_00FF),
    "GANG_STATUS_PENDING": (8, 0x0000_FF00),
    "PLANE_ID": (0, 0x0000_0003),
}
FLAGS = {
    "COMMIT_GO": 1 << 31, "DRAIN_DISCARD": 1 << 8, "DRAIN_RESUME": 1 << 30, "DRAIN_GO": 1 << 31,
    "INJECT_DOUBLE": 1 << 24, "INJECT_ARM": 1 << 31, "STAT_BYTES_HI_MASK": 0x0000_FFFF,
    "INT_MASK": 0x0000_00FF, "GLOBAL_PENDING_GANG": 1 << 1, "PLANE_CHECK": 1 << 8,
    "STAMP_SOURCE": 1 << 0, "STAMP_RESIDENCE": 1 << 1, "COL_MARK_ENABLE": 1 << 31,
}
CAUSES = ("PROTOCOL", "CREDIT_VIOL", "DESC_UNCORR", "DATA_UNCORR", "CORRECTED", "DRAIN_DONE",
          "TIMEOUT", "LINK_LOSS")
CODES = {
    "MODE_ONE": 0, "MODE_TWO": 1, "MODE_FOUR": 2, "INJECT_TARGET_DATA": 0,
    "INJECT_TARGET_SIDE": 1, "INJECT_TARGET_DESC": 2, "TIMEOUT_TICK": 1024, "APB_ADDR_W": 16,
    "ROW_REGION_SIZE_W": 8, "QUANTUM_W": 8, "GANG_LANES": GANG_LANES,
}
INJECT_TARGET_RESERVED = 3

# Forwarded registers take up to three wait states, the others none
FORWARDED = {0x020, 0x024, 0x028, 0x050}
FORWARDED_WAITS = 3
COUNTER_BASE = 0x800

# Core cycles for a go to an idle row to show in DRAIN_STATUS
IDLE_DRAIN_CORE = 40

# Packets that end a word before their declared length
SHORT_BYTES = 96
SHORT_WORDS = 2

# Core cycles of a core reset, and its start from the start of an access
RESET_CORE_CYCLES = 40
CUT_OFFSETS = range(-6, 5)
APB_LIMIT = 64


class Register:

    def __init__(self, name, address, kind, reset, fields):
        self.name = name
        self.address = address
        self.kind = kind
        self.reset = reset
        self.fields = fields


def spec_map(ports):
    """Every mapped register of a build, addressed through the header."""
    if ports not in PARAM_RESET:
        raise ValueError(f"the register table gives no PARAM reset for {ports} ports")
    port_bits = (1 << ports) - 1
    group_bits = (1 << (ports // GANG_LANES)) - 1
    bits = {"GANG": group_bits, "GANG_STATUS": group_bits | group_bits << 8}
    registers = []
    for name, (_, kind, reset, fields) in GLOBALS.items():
        if name == "PARAM":
            reset = PARAM_RESET[ports]
        elif name in ("IN_ENABLE", "OUT_ENABLE"):
            reset = ENABLE_RESET[ports]
        if fields is None:
            fields = bits.get(name, port_bits)
        registers.append(Register(name, regs[f"REG_{name}"], kind, reset, fields))
    for index in range(ports):
        for table in (ROWS, COLUMNS, MARKS):
            for name, (_, kind, reset, fields) in table.items():
                address = regs[f"REG_{name}"](index)
                registers.append(Register(f"{name}({index})", address, kind, reset, fields))
        for cls in range(CLASSES):
            for name in CLASS_COUNTERS:
                address = regs.REG_STAT_CLASS(index, cls, regs[f"REG_STAT_{name}_OFFSET"])
                registers.append(Register(f"{name}({index}, {cls})", address, RO, 0, ALL_ONES))
        for name in PORT_COUNTERS:
            address = regs.REG_STAT(index, regs[f"REG_STAT_{name}_OFFSET"])
            registers.append(Register(f"{name}({index})", address, RO, 0, ALL_ONES))
    return registers


def unmapped_addresses(ports):
    """Word addresses that the register table leaves free, and unaligned ones."""
    addresses = [0x008, 0x00C, 0x02C, 0x068, 0x06C, 0x07C, 0x080, 0x0FC, 0x380, 0x3FC, 0x400,
                 0x7FC, 0x810, 0x814, 0xFFC, 0x8000, 0xFFFC]
    if ports < 32:
        for base in (0x100, 0x200):
            addresses += [base + 8 * ports, base + 8 * ports + 4, base + 0xF8, base + 0xFC]
        addresses += [0x300 + MARK_STRIDE * ports, 0x37C]
        addresses += [STAT_BASE + STAT_STRIDE * ports, STAT_BASE + STAT_STRIDE * ports + 0xB0]
    addresses.append(STAT_BASE + STAT_STRIDE * 32)
    for port in sorted({0, ports - 1}):
        block = STAT_BASE + STAT_STRIDE * port
        for cls in range(CLASSES):
            addresses += [block + CLASS_STRIDE * cls + 0x18, block + CLASS_STRIDE * cls + 0x1C]
        addresses += [block + 0xCC, block + 0xD0, block + 0xFC]
    unaligned = [0x001, 0x002, 0x003, 0x011, 0x026, 0x102, 0x207, 0x801, 0x1002, 0x10B3]
    return addresses, unaligned


def field(value, name):
    shift, mask = FIELDS[name]
    return (value & mask) >> shift


def inject_refused(value, ports):
    """An ECC_INJECT value that arms with target 3 or an index outside the build."""
    if not value & FLAGS["INJECT_ARM"]:
        return False
    return (field(value, "INJECT_TARGET") == INJECT_TARGET_RESERVED
            or field(value, "INJECT_ROW") >= ports or field(value, "INJECT_COL") >= ports)


def strobe_mask(strobes):
    return sum(0xFF << (8 * byte) for byte in range(4) if (strobes >> byte) & 1)


class RegisterCheck:
    """APB transfers against a register image kept from the register table."""

    def __init__(self, env):
        self.env = env
        self.ports = env.num_ports
        self.registers = spec_map(self.ports)
        self.by_address = {register.address: register for register in self.registers}
        self.image = {register.address: register.reset for register in self.registers}
        self.checks = defaultdict(int)
        self.failures = defaultdict(int)
        self.waits = defaultdict(int)
        self.group = "setup"
        self.transfers = 0

    def check(self, condition, text):
        self.checks[self.group] += 1
        if not condition:
            self.failures[self.group] += 1
            self.env.error(f"{self.group}: {text}")
        return condition

    # Drive one APB transfer and return read data, PSLVERR and wait states
    async def transfer(self, address, value=None, strobes=0xF, limit=APB_LIMIT):
        env = self.env
        dut = env.dut
        bus = env.apb.bus
        write = value is not None
        async with env.apb_lock:
            # The master's idle event is first set by its own first transfer
            while not env.apb.idle:
                await RisingEdge(dut.core_clk)
            await RisingEdge(dut.core_clk)
            bus.paddr.value = address
            bus.pwrite.value = int(write)
            bus.pwdata.value = value if write else 0
            bus.pstrb.value = strobes if write else 0
            # Vary PPROT, which the switch ignores
            bus.pprot.value = self.transfers % 8
            bus.penable.value = 0
            bus.psel.value = 1
            await RisingEdge(dut.core_clk)
            bus.penable.value = 1
            waits = 0
            while True:
                await FallingEdge(dut.core_clk)
                if int(bus.pready.value):
                    break
                waits += 1
                if waits > limit:
                    break
            data = int(bus.prdata.value)
            error = int(bus.pslverr.value)
            await RisingEdge(dut.core_clk)
            bus.psel.value = 0
            bus.penable.value = 0
            bus.pwrite.value = 0
            bus.pstrb.value = 0
        self.transfers += 1
        kind = "write" if write else "read"
        if waits > limit:
            self.check(False, f"{kind} of {address:#06x} not ready within {limit} core cycles")
        if write and not error:
            env.stats.register_write(address, value & strobe_mask(strobes), env.cycle)
        return data, error, waits

    def wait_bound(self, address):
        if address in FORWARDED or address >= COUNTER_BASE:
            return FORWARDED_WAITS
        return 0

    async def read(self, address, refused=False):
        data, error, waits = await self.transfer(address)
        self.note_waits(address, waits, "read")
        self.check(error == int(refused), f"read of {address:#06x}: PSLVERR {error}, expected "
                   f"{int(refused)}")
        if refused:
            self.check(data == 0, f"refused read of {address:#06x} returned {data:#010x}")
        return data

    async def write(self, address, value, strobes=0xF, refused=False):
        _, error, waits = await self.transfer(address, value, strobes)
        self.note_waits(address, waits, "write")
        self.check(error == int(refused), f"write of {value:#010x} to {address:#06x} with "
                   f"strobes {strobes:04b}: PSLVERR {error}, expected {int(refused)}")
        return error

    def note_waits(self, address, waits, kind):
        register = self.by_address.get(address)
        if register is None:
            return
        bound = self.wait_bound(address)
        self.waits[bound] = max(self.waits[bound], waits)
        group, self.group = self.group, "wait states"
        self.check(waits <= bound, f"{kind} of {register.name} took {waits} wait states, at "
                   f"most {bound} allowed")
        self.group = group

    async def expect(self, register, want, why=""):
        seen = await self.read(register.address)
        return self.check(seen == want, f"{register.name} at {register.address:#06x} reads "
                          f"{seen:#010x}, expected {want:#010x}{why}")

    async def expect_image(self, why=""):
        for register in self.registers:
            await self.expect(register, self.image[register.address], why)

    def register(self, name):
        return self.by_address[regs[f"REG_{name}"]]

    def writable(self):
        return [register for register in self.registers if register.kind in (RW, SH)]

    # Write a value as the table says the register takes it
    async def put(self, register, value, strobes=0xF):
        mask = strobe_mask(strobes)
        left = (self.image[register.address] & ~mask) | (value & mask)
        refused = register.name == "ECC_INJECT" and inject_refused(left, self.ports)
        await self.write(register.address, value, strobes, refused)
        if not refused:
            self.image[register.address] = left & register.fields
        return not refused

    def summary(self):
        for group in self.checks:
            verdict = "FAIL" if self.failures[group] else "PASS"
            self.env.log.info("registers: %-34s %s, %d checks, %d failed", group, verdict,
                              self.checks[group], self.failures[group])
        self.env.log.info("registers: most wait states seen %s",
                          ", ".join(f"{waits} where {bound} allowed"
                                    for bound, waits in sorted(self.waits.items())))


def check_header(check):
    """Compare the header's names with the register table and field descriptions."""
    check.group = "header against the specification"

    def same(name, seen, want):
        check.check(seen == want, f"MCQ_{name} is {seen:#x}, the specification gives {want:#x}")

    for name, (offset, _, _, _) in GLOBALS.items():
        same(f"REG_{name}", regs[f"REG_{name}"], offset)
    for name in regs.specified:
        check.check(False, f"MCQ_{name} is not defined in the header")
    for table, stride in ((ROWS, ROW_STRIDE), (COLUMNS, COLUMN_STRIDE), (MARKS, MARK_STRIDE)):
        for name, (offset, _, _, _) in table.items():
            for index in range(32):
                same(f"REG_{name}({index})", regs[f"REG_{name}"](index), offset + stride * index)
    for port in range(32):
        for cls in range(CLASSES):
            for name, offset in CLASS_COUNTERS.items():
                address = regs.REG_STAT_CLASS(port, cls, regs[f"REG_STAT_{name}_OFFSET"])
                same(f"REG_STAT_CLASS({port}, {cls}, {name})", address,
                     STAT_BASE + STAT_STRIDE * port + CLASS_STRIDE * cls + offset)
        for name, offset in PORT_COUNTERS.items():
            address = regs.REG_STAT(port, regs[f"REG_STAT_{name}_OFFSET"])
            same(f"REG_STAT({port}, {name})", address, STAT_BASE + STAT_STRIDE * port + offset)
    for name, (shift, mask) in FIELDS.items():
        same(f"{name}_SHIFT", regs[f"{name}_SHIFT"], shift)
        same(f"{name}_MASK", regs[f"{name}_MASK"], mask)
    for name, value in {**FLAGS, **CODES}.items():
        same(name, regs[name], value)
    for cause, name in enumerate(CAUSES):
        same(f"INT_{name}", regs[f"INT_{name}"], 1 << cause)
    for cls in range(CLASSES):
        same(f"ROW_REGION_SIZE_SHIFT({cls})", regs.ROW_REGION_SIZE_SHIFT(cls), 8 * cls)
        same(f"ROW_REGION_SIZE_MASK({cls})", regs.ROW_REGION_SIZE_MASK(cls), 0xFF << (8 * cls))
        same(f"COL_QUANTUM_SHIFT({cls})", regs.COL_QUANTUM_SHIFT(cls), 8 * cls)
        same(f"COL_QUANTUM_MASK({cls})", regs.COL_QUANTUM_MASK(cls), 0xFF << (8 * cls))
        same(f"COL_MARK_THR_SHIFT({cls})", regs.COL_MARK_THR_SHIFT(cls), 8 * cls)
        same(f"COL_MARK_THR_MASK({cls})", regs.COL_MARK_THR_MASK(cls), 0x1F << (8 * cls))
    same("ID_VALUE", regs.ID_VALUE, ID_VALUE)
    for size in PARAM_RESET:
        same(f"PARAM_RESET({size})", regs.PARAM_RESET(size), PARAM_RESET[size])
        same(f"PORT_MASK({size})", regs.PORT_MASK(size), ENABLE_RESET[size])
        same(f"IN_ENABLE_RESET({size})", regs.IN_ENABLE_RESET(size), ENABLE_RESET[size])
        same(f"OUT_ENABLE_RESET({size})", regs.OUT_ENABLE_RESET(size), ENABLE_RESET[size])
        same(f"GANG_GROUPS({size})", regs.GANG_GROUPS(size), size // GANG_LANES)
        same(f"GANG_MASK({size})", regs.GANG_MASK(size), (1 << (size // GANG_LANES)) - 1)
    resets = {
        "HOL_TIMEOUT": "HOL_TIMEOUT", "INT_STATUS": "INT_STATUS", "INT_ENABLE": "INT_ENABLE",
        "PENDING": "ROW_PENDING", "DRAIN_STATUS": "DRAIN_STATUS", "COMMIT_ERROR": "COMMIT_ERROR",
        "ROW_EPOCH": "ROW_EPOCH", "ECC_INJECT": "ECC_INJECT", "STAT": "ECC_CORR",
        "GANG": "GANG", "GANG_STATUS": "GANG_STATUS", "PLANE_ID": "PLANE_ID",
        "STAMP_CTRL": "STAMP_CTRL",
    }
    for name, register in resets.items():
        same(f"{name}_RESET", regs[f"{name}_RESET"], GLOBALS[register][2])
    for table in (ROWS, COLUMNS, MARKS):
        for name, (_, _, reset, _) in table.items():
            same(f"{name}_RESET", regs[f"{name}_RESET"], reset)
    check.env.log.info("registers: header names compared with the register table")


async def check_identification(check):
    check.group = "identification and parameters"
    ident = await check.read(regs.REG_ID)
    check.check(ident == ID_VALUE, f"ID reads {ident:#010x}, expected {ID_VALUE:#010x}")
    param = await check.read(regs.REG_PARAM)
    ports = (param & regs.PARAM_PORTS_MASK) >> regs.PARAM_PORTS_SHIFT
    words = (param & regs.PARAM_XP_WORDS_MASK) >> regs.PARAM_XP_WORDS_SHIFT
    check.env.log.info("registers: ID %#010x, PARAM %#010x (%d ports, %d crosspoint words)",
                       ident, param, ports, words)
    check.check(ports == check.ports, f"PARAM gives {ports} ports in a {check.ports}-port build")
    check.check(words == XP_WORDS, f"PARAM gives {words} crosspoint words, expected {XP_WORDS}")
    check.check(param == PARAM_RESET[check.ports], f"PARAM reads {param:#010x}, expected "
                f"{PARAM_RESET[check.ports]:#010x}")


async def walk_fields(check):
    """Walking ones and zeros through every writable register, then byte strobes."""
    for register in check.writable():
        saved = check.image[register.address]
        for bit in range(32):
            for value in (1 << bit, ALL_ONES ^ (1 << bit)):
                check.group = "walking ones and zeros"
                before = check.image[register.address]
                taken = await check.put(register, value)
                want = check.image[register.address]
                seen = await check.read(register.address)
                inside = (seen ^ want) & register.fields
                outside = seen & ~register.fields & ALL_ONES
                check.check(not inside, f"{register.name} written {value:#010x} reads "
                            f"{seen:#010x}, expected {want:#010x}"
                            + ("" if taken else f" (refused, kept {before:#010x})"))
                check.group = "reserved bits"
                check.check(not outside, f"{register.name} written {value:#010x} reads reserved "
                            f"bits {outside:#010x}")
        check.group = "walking ones and zeros"
        await check.put(register, saved)
        await check.expect(register, saved, " after the restore")
    check.env.log.info("registers: walked %d writable registers", len(check.writable()))

    # Write each byte alone
    check.group = "byte strobes"
    for register in check.writable():
        saved = check.image[register.address]
        for strobes in (0b0001, 0b0010, 0b0100, 0b1000, 0b0101, 0b1010):
            value = ~check.image[register.address] & ALL_ONES
            await check.put(register, value, strobes)
            await check.expect(register, check.image[register.address],
                               f" after strobes {strobes:04b}")
        await check.put(register, saved)
        await check.expect(register, saved, " after the restore")
    check.env.log.info("registers: byte strobes written to %d registers", len(check.writable()))


async def write_read_only(check):
    """Writes to read-only registers and counters are ignored with no error."""
    check.group = "read-only and write-only registers"
    for register in check.registers:
        if register.kind != RO:
            continue
        for value in (ALL_ONES, 0):
            await check.write(register.address, value)
        await check.expect(register, check.image[register.address], " after writes")

    # Expect write-only registers to read zero after writes without go
    idle = {"GLOBAL_COMMIT": ALL_ONES ^ regs.COMMIT_GO, "INT_SET": 0,
            "ROW_COMMIT": ALL_ONES ^ regs.COMMIT_GO, "COL_COMMIT": ALL_ONES ^ regs.COMMIT_GO,
            "DRAIN_CTRL": ALL_ONES ^ regs.DRAIN_GO}
    for name, value in idle.items():
        register = check.register(name)
        await check.write(register.address, value)
        await check.expect(register, 0)
    await check.expect_image(" after writes to read-only registers")


async def check_unmapped(check):
    check.group = "unmapped and unaligned accesses"
    addresses, unaligned = unmapped_addresses(check.ports)
    for address in addresses + unaligned:
        await check.read(address, refused=True)
        await check.write(address, ALL_ONES, refused=True)
        await check.write(address, 0, refused=True)
    check.env.log.info("registers: %d unmapped and %d unaligned addresses refused", len(addresses),
                       len(unaligned))
    await check.expect_image(" after refused writes")


async def check_interrupts(check):
    check.group = "interrupt registers"
    env = check.env
    status = check.register("INT_STATUS")
    enable = check.register("INT_ENABLE")

    async def irq():
        for _ in range(4):
            await RisingEdge(env.dut.core_clk)
        return int(env.dut.irq.value)

    # Set each cause, enable it alone, then clear it
    for cause, name in enumerate(CAUSES):
        mask = regs[f"INT_{name}"]
        await check.write(regs.REG_INT_SET, mask)
        await check.expect(status, 1 << cause, f" after INT_SET of {name}")
        check.check(await irq() == 0, f"irq high for {name} with INT_ENABLE 0")
        await check.put(enable, 1 << cause)
        check.check(await irq() == 1, f"irq low for {name} with its enable set")
        await check.put(enable, 0xFF ^ (1 << cause))
        check.check(await irq() == 0, f"irq high for {name} with only the other causes enabled")
        await check.write(regs.REG_INT_STATUS, 0xFF ^ (1 << cause))
        await check.expect(status, 1 << cause, f" after a write of 1 to the other causes")
        await check.put(enable, 0xFF)
        await check.write(regs.REG_INT_STATUS, 1 << cause)
        await check.expect(status, 0, f" after a write of 1 to {name}")
        check.check(await irq() == 0, f"irq high after {name} was cleared")
        await check.put(enable, 0)

    # Expect the reserved bits of INT_SET to set nothing
    await check.write(regs.REG_INT_SET, ALL_ONES ^ 0xFF)
    await check.expect(status, 0, " after INT_SET with reserved bits only")
    await check.expect(check.register("INT_SET"), 0)
    env.log.info("registers: every interrupt cause set, enabled and cleared")


async def read_core_cycles(check, address, bit, want, limit):
    """Poll a register bit and return the core cycles taken, None past the limit."""
    start = get_sim_time("ps")
    while True:
        value = await check.read(address)
        taken = (get_sim_time("ps") - start) / CORE_PERIOD_PS
        if (value >> bit) & 1 == want:
            return taken
        if taken > limit:
            return None


async def check_tready(check, want, why):
    await check.env.cycles(8)
    ready = int(check.env.dut.s_axis_tready.value)
    check.check(ready == want, f"ingress tready {ready:#x} {why}, expected {want:#x}")


async def drain_idle_row(check, row, what, refused=False):
    """Drain an idle row, which applies its pending commit and toggles its epoch."""
    await check.write(regs.REG_DRAIN_CTRL, command(row))
    first = await check.read(regs.REG_DRAIN_STATUS)
    check.check(not (first >> row) & 1, f"{what}: DRAIN_STATUS reads {first:#x} right after go")
    taken = await read_core_cycles(check, regs.REG_DRAIN_STATUS, row, 1, 4 * IDLE_DRAIN_CORE)
    check.check(taken is not None and taken <= IDLE_DRAIN_CORE + 8,
                f"{what}: DRAIN_STATUS set after {taken} core cycles, within {IDLE_DRAIN_CORE} "
                f"expected for an idle row")
    check.image[regs.REG_ROW_EPOCH] ^= 1 << row
    await check.expect(check.register("DRAIN_STATUS"), 1 << row, f" after the {what}")
    await check.expect(check.register("ROW_PENDING"), 0, f" after the {what}")
    await check.expect(check.register("COMMIT_ERROR"), (1 << row) if refused else 0,
                       f" after the {what}")
    await check.expect(check.register("ROW_EPOCH"), check.image[regs.REG_ROW_EPOCH],
                       f" after the {what}")
    await check.expect(check.register("INT_STATUS"), regs.INT_DRAIN_DONE, f" after the {what}")
    await check.expect(check.register("DRAIN_CTRL"), 0)
    await check.write(regs.REG_INT_STATUS, regs.INT_DRAIN_DONE)


async def global_commit(check):
    """Commit the global set with GANG at 0, so that every group stays split."""
    await check.expect(check.register("GANG"), 0, " before a global commit")
    await check.write(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    await check.expect(check.register("GLOBAL_PENDING"), 0, " after a global commit")
    await check.expect(check.register("GANG_STATUS"), 0, " after a global commit")


async def check_commands(check):
    env = check.env
    ports = check.ports
    port_bits = (1 << ports) - 1

    # Apply a global commit at once
    check.group = "global commit"
    timeout = check.register("HOL_TIMEOUT")
    await check.put(timeout, 0x0000_0005)
    await global_commit(check)
    await check.expect(check.register("GLOBAL_COMMIT"), 0)
    await check.expect(timeout, 5)
    await check.put(timeout, 0)
    await global_commit(check)

    # Commit the plane settings, whose shadows read back as written
    check.group = "plane commit"
    plane = check.register("PLANE_ID")
    stamp = check.register("STAMP_CTRL")
    for plane_value, stamp_value in ((0x0000_0102, 1), (0x0000_0003, 2), (0x0000_0101, 3),
                                     (0, 0)):
        await check.put(plane, plane_value)
        await check.put(stamp, stamp_value)
        await global_commit(check)
        await check.expect(plane, plane_value, " after a global commit")
        await check.expect(stamp, stamp_value, " after a global commit")

    # Refuse a row commit of mode 3 on each row
    check.group = "row commit and COMMIT_ERROR"
    errors = check.register("COMMIT_ERROR")
    pending = check.register("ROW_PENDING")
    for row in range(ports):
        mode = check.by_address[regs.REG_ROW_MODE(row)]
        await check.put(mode, 3)
        await check.write(regs.REG_ROW_COMMIT, commit_command(row))
        await check.expect(errors, 1 << row, f" after the commit of mode 3 on row {row}")
        await check.expect(pending, 0, f" after the refused commit of row {row}")
        await check.write(regs.REG_COMMIT_ERROR, port_bits ^ (1 << row))
        await check.expect(errors, 1 << row, " after a write of 1 to the other rows")
        await check.write(regs.REG_COMMIT_ERROR, 1 << row)
        await check.expect(errors, 0, f" after a write of 1 to row {row}")
        await check.put(mode, 0)

    # Drain each row twice, the second time with a new commit while it is held
    check.group = "row drain, DRAIN_STATUS and ROW_EPOCH"
    status = check.register("DRAIN_STATUS")
    for row in range(ports):
        await check.write(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        await check.expect(status, 0, f" after a resume of idle row {row}")
        await check.expect(check.register("INT_STATUS"), 0, f" after a resume of idle row {row}")
        await check_tready(check, port_bits, f"after a resume of idle row {row}")
        for turn in ("first", "second"):
            await check.write(regs.REG_ROW_COMMIT, commit_command(row))
            await check.expect(pending, 1 << row, f" after a valid commit of row {row}")
            await check.expect(check.register("ROW_COMMIT"), 0)
            await drain_idle_row(check, row, f"{turn} drain of row {row}")
            await check_tready(check, port_bits ^ (1 << row), f"with row {row} drained and held")
        await check.write(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
        await check.expect(status, 0, f" after the resume of row {row}")
        await check_tready(check, port_bits, f"after the resume of row {row}")

    # Refuse a commit at the end of the drain once its shadow has been made invalid
    row = ports - 1
    mode = check.by_address[regs.REG_ROW_MODE(row)]
    await check.write(regs.REG_ROW_COMMIT, commit_command(row))
    await check.put(mode, 3)
    await drain_idle_row(check, row, f"drain of row {row} with mode 3 written after its commit",
                         refused=True)
    await check.put(mode, 0)
    await check.write(regs.REG_COMMIT_ERROR, 1 << row)
    await check.expect(errors, 0, f" after a write of 1 to row {row}")
    await check.write(regs.REG_DRAIN_CTRL, command(row, regs.DRAIN_RESUME))
    await check.expect(status, 0, f" after the resume of row {row}")
    env.log.info("registers: every row drained twice and resumed, ROW_EPOCH %#x",
                 check.image[regs.REG_ROW_EPOCH])

    # Take a column commit at once, and refuse one with a zero quantum in class 1 to 3
    check.group = "column commit"
    for column in range(ports):
        quanta = check.by_address[regs.REG_COL_QUANTA(column)]
        await check.write(regs.REG_COL_COMMIT, commit_command(column))
        await check.expect(check.register("COL_PENDING"), 0,
                           f" after the commit of column {column}")
        for cls in range(1, CLASSES):
            await check.put(quanta, 0x2828_2828 & ~regs.COL_QUANTUM_MASK(cls))
            await check.write(regs.REG_COL_COMMIT, commit_command(column), refused=True)
        await check.put(quanta, 0x2828_2800)
        await check.write(regs.REG_COL_COMMIT, commit_command(column))
        await check.put(quanta, 0x2828_2828)
        await check.write(regs.REG_COL_COMMIT, commit_command(column))
        await check.expect(check.register("COL_COMMIT"), 0)

    # Refuse a command with go set and an index outside the build
    check.group = "commands outside the build"
    outside = [ports, 31] if ports < 32 else []
    for index in outside:
        await check.write(regs.REG_ROW_COMMIT, commit_command(index), refused=True)
        await check.write(regs.REG_COL_COMMIT, commit_command(index), refused=True)
        await check.write(regs.REG_DRAIN_CTRL, command(index), refused=True)
        await check.write(regs.REG_DRAIN_CTRL, command(index, regs.DRAIN_RESUME), refused=True)
    await check.expect_image(" after the commands")


async def check_strides(check):
    """A distinct value in every row and column register, read back through the header."""
    check.group = "row and column strides"
    ports = check.ports
    for index in range(ports):
        values = {
            regs.REG_ROW_MODE(index): index & 0x3,
            regs.REG_ROW_REGION(index): 0x8040_2010 ^ (index * 0x0103_0507),
            regs.REG_COL_MODE(index): (index & 1) | ((index % 15 + 1) << 4),
            regs.REG_COL_QUANTA(index): 0x0101_0101 * (index + 1) ^ 0x0010_2030,
            regs.REG_COL_MARK(index): (0x0102_0304 * (index + 1) ^ 0x8010_0811) & 0x9F1F_1F1F,
        }
        for address, value in values.items():
            await check.put(check.by_address[address], value)
    for table in (ROWS, COLUMNS, MARKS):
        for name in table:
            for index in range(ports):
                register = check.by_address[regs[f"REG_{name}"](index)]
                await check.expect(register, check.image[register.address])
    await check.expect_image(" with distinct row and column values")


async def check_link_reset(check):
    """A link reset alone keeps every register, and the APB port works during it."""
    check.group = "link reset alone"
    env = check.env
    dut = env.dut
    enable = check.register("INT_ENABLE")
    await check.put(enable, 0x5A)
    await check.write(regs.REG_INT_SET, regs.INT_TIMEOUT)
    check.image[regs.REG_INT_STATUS] = regs.INT_TIMEOUT
    await check.put(check.register("ECC_INJECT"), 0x0011_0203)
    await check.put(check.register("HOL_TIMEOUT"), 0x1234)

    await Timer(env.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
    dut.link_rst_n.value = 0
    env.in_reset = True
    await env.cycles(4)
    await check.expect_image(" during a link reset")
    await check.put(enable, 0xA5)
    await check.expect(enable, 0xA5, " written during a link reset")
    dut.link_rst_n.value = 1
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    await env.wait_ready()
    await check.expect_image(" after a link reset")
    env.log.info("registers: every register kept through a link reset")


async def enter_core_reset(check):
    env = check.env
    env.dut.core_rst_n.value = 0
    env.in_reset = True
    env.feeding = False
    env.credit_open = False


async def leave_core_reset(check):
    env = check.env
    env.scoreboard.core_reset()
    restart_adapters(env)
    await RisingEdge(env.dut.core_clk)
    env.dut.core_rst_n.value = 1


async def held_access(check, address, value=None):
    """Start an access during the core reset and expect it held until the release."""
    env = check.env
    dut = env.dut
    for _ in range(64):
        await RisingEdge(dut.link_clk)
        if int(dut.s_axis_tready.value) == 0:
            break
    check.check(int(dut.s_axis_tready.value) == 0, "ingress tready high during the core reset")
    await env.cycles(8)
    access = cocotb.start_soon(check.transfer(address, value, limit=400))
    early = False
    for _ in range(40):
        await FallingEdge(dut.core_clk)
        early |= bool(int(dut.s_apb_pready.value))
    check.check(not early, f"s_apb_pready high for an access to {address:#06x} made during the "
                f"core reset")
    await leave_core_reset(check)
    data, error, waits = await access
    kind = "read" if value is None else "write"
    env.log.info("registers: %s of %#06x made during the core reset completed after %d wait "
                 "states, data %#010x", kind, address, waits, data)
    check.check(not error, f"{kind} of {address:#06x} made during the core reset: PSLVERR")
    return data


async def cut_access(check, address, value, offset):
    """Assert the core reset a number of core cycles after an access starts, or before it.

    Return the access's data, PSLVERR, wait states and whether it completed
    before the reset was released.
    """
    env = check.env
    dut = env.dut
    env.in_reset = True
    env.feeding = False
    env.credit_open = False

    async def pulse(delay):
        for _ in range(delay):
            await RisingEdge(dut.core_clk)
        dut.core_rst_n.value = 0
        for _ in range(RESET_CORE_CYCLES):
            await RisingEdge(dut.core_clk)
        await leave_core_reset(check)

    reset = cocotb.start_soon(pulse(max(offset, 0)))
    for _ in range(-offset):
        await RisingEdge(dut.core_clk)
    data, error, waits = await check.transfer(address, value, limit=400)
    during = int(dut.core_rst_n.value) == 0
    await reset
    await env.wait_ready()
    return data, error, waits, during


async def check_reset_cuts(check):
    """Forwarded accesses that a core reset meets before or in their wait states."""
    check.group = "core reset and a forwarded access"
    env = check.env
    old = 0x3C
    outcomes = defaultdict(int)
    for offset in CUT_OFFSETS:
        await check.put(check.register("INT_ENABLE"), old)
        data, error, waits, during = await cut_access(check, regs.REG_INT_ENABLE, None, offset)
        if not during:
            outcome = "held"
        elif data == 0:
            outcome = "lost"
        else:
            outcome = "served"
        outcomes[outcome] += 1
        env.log.info("registers: read of INT_ENABLE, core reset %+d core cycles from its start: "
                     "%s, data %#x, PSLVERR %d, %d wait states", offset, outcome, data, error,
                     waits)
        check.check(not error, f"read with the core reset at {offset:+d}: PSLVERR")
        check.check(outcome != "served" or (data == old and waits <= FORWARDED_WAITS),
                    f"read with the core reset at {offset:+d} returned {data:#x} after {waits} "
                    f"wait states, expected {old:#x} within {FORWARDED_WAITS} or 0")
        check.check(outcome != "held" or data == 0, f"read held through the core reset returned "
                    f"{data:#x}, expected the reset value 0")
        check.image = {register.address: register.reset for register in check.registers}
        await check.expect(check.register("INT_ENABLE"), 0, " after the core reset")

    # Expect at least one read lost in its wait states, or the case was never met
    env.log.info("registers: reads met by a core reset: %s", dict(outcomes))
    check.check(outcomes["lost"] > 0, "no read was lost to the core reset in its wait states")

    # Expect a write lost to the reset to do nothing, and a held one to act
    written = 0x0001_0102
    for offset in CUT_OFFSETS:
        data, error, waits, during = await cut_access(check, regs.REG_ECC_INJECT, written, offset)
        want = 0 if during else written
        env.log.info("registers: write of ECC_INJECT, core reset %+d core cycles from its start: "
                     "%s, PSLVERR %d, %d wait states", offset,
                     "completed during the reset" if during else "held", error, waits)
        check.check(not error, f"write with the core reset at {offset:+d}: PSLVERR")
        await check.expect(check.register("ECC_INJECT"), want,
                           f" after a write met by a core reset at {offset:+d}")
        await check.put(check.register("ECC_INJECT"), 0)
    await check.expect_image(" after the accesses met by a core reset")


async def check_core_reset(check):
    """A core reset alone returns every register to its reset value."""
    check.group = "core reset alone"
    env = check.env
    ports = check.ports

    # Leave row 0 drained and held, a valid commit pending on the last row and
    # every GANG bit written but not committed
    await check.write(regs.REG_DRAIN_CTRL, command(0))
    await read_core_cycles(check, regs.REG_DRAIN_STATUS, 0, 1, 4 * IDLE_DRAIN_CORE)
    await check.put(check.by_address[regs.REG_ROW_MODE(ports - 1)], 0)
    await check.put(check.by_address[regs.REG_ROW_REGION(ports - 1)], 0x80)
    await check.write(regs.REG_ROW_COMMIT, commit_command(ports - 1))
    await check.put(check.register("ECC_INJECT"), regs.INJECT_ARM)
    await check.put(check.register("IN_ENABLE"), 0x5)
    await check.put(check.register("GANG"), (1 << (ports // GANG_LANES)) - 1)
    await check.put(check.register("PLANE_ID"), 0x0000_0103)
    await check.put(check.register("STAMP_CTRL"), 3)
    state = {name: await check.read(regs[f"REG_{name}"])
             for name in ("DRAIN_STATUS", "ROW_PENDING", "ROW_EPOCH", "INT_STATUS", "ECC_INJECT",
                          "GANG")}
    env.log.info("registers: before the core reset %s",
                 ", ".join(f"{name} {value:#x}" for name, value in state.items()))

    # Read during the reset, which must wait for the release and see the reset value
    await Timer(env.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
    await enter_core_reset(check)
    data = await held_access(check, regs.REG_IN_ENABLE)
    check.check(data == ENABLE_RESET[ports], f"read made during the core reset returned "
                f"{data:#010x}, expected {ENABLE_RESET[ports]:#010x}")
    await env.wait_ready()
    check.image = {register.address: register.reset for register in check.registers}
    await check.expect_image(" after a core reset")
    env.log.info("registers: every register back at its reset value after a core reset")

    # Write during the reset, which must reach the register after the release
    await check.put(check.register("INT_ENABLE"), 0x5A)
    await enter_core_reset(check)
    await held_access(check, regs.REG_INT_ENABLE, 0x3C)
    await env.wait_ready()
    check.image[regs.REG_INT_ENABLE] = 0x3C
    await check.expect_image(" after a write made during a core reset")

    await check_reset_cuts(check)


@cocotb.test()
async def test_register_map(dut):
    env = FabricEnv(dut, seed=2501, credit_delay=8, cycle_limit=400000)
    await env.start()
    check = RegisterCheck(env)
    env.log.info("registers: %d mapped registers at %d ports", len(check.registers), check.ports)

    # Compare the header with the register table
    check_header(check)

    # Read every register after the power-on reset
    check.group = "power-on reset"
    await check.expect_image(" after the power-on reset")
    await check_identification(check)

    await walk_fields(check)
    await write_read_only(check)
    await check_unmapped(check)
    await check_interrupts(check)
    await check_commands(check)
    await check_strides(check)
    await check_link_reset(check)
    await check_core_reset(check)

    # Expect clean traffic through every pair afterwards
    for src in range(env.num_ports):
        for out in range(env.num_ports):
            env.offer(env.new_packet(src, 1 << out, 0,
                                     env.rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)))
    await env.drain(limit=6000)
    check.summary()
    env.finish()


@cocotb.test()
async def test_statistics_map(dut):
    """A distinct count in every class and port counter, read through the header."""
    env = FabricEnv(dut, seed=2502, mode=MODE_FOUR, credit_delay=8, cycle_limit=60000)
    await env.start()
    check = RegisterCheck(env)
    check.group = "statistics strides"
    ports = env.num_ports

    # Send count(p, k) packets of class k from input p to the next output
    counts = {}
    lengths = {}
    for src in range(ports):
        for cls in range(CLASSES):
            counts[src, cls] = 1 + src + ports * cls
            lengths[src, cls] = MIN_BYTES + 4 * (src * CLASSES + cls)
            for _ in range(counts[src, cls]):
                env.offer(env.new_packet(src, 1 << ((src + 1) % ports), cls, lengths[src, cls]))

    # Send src + 1 marked packets from each input to the output after next
    marked = {}
    for src in range(ports):
        marked[src] = src + 1
        for _ in range(marked[src]):
            packet = env.new_packet(src, 1 << ((src + 2) % ports), 0, MIN_BYTES - 2)
            check.check(env.model.predict(packet) == DROP_MARKED, "a 30-byte packet not marked")
            env.offer(packet)

    # Send src + 1 packets that end a word early from each input to the output before
    short = {}
    for src in range(ports):
        short[src] = src + 1
        for _ in range(short[src]):
            packet = env.new_packet(src, 1 << ((src - 1) % ports), 0, SHORT_BYTES,
                                    sent_words=SHORT_WORDS)
            check.check(env.model.predict(packet) == DROP_ERROR, "a short packet not errored")
            env.offer(packet)
    await env.drain(limit=20000, statistics=False)
    await env.cycles(SETTLE)
    env.log.info("registers: %d packets sent, reading the counters of %d ports",
                 env.scoreboard.sent, ports)

    # Read every class counter through the header's addresses
    def expected(port, cls):
        source = (port - 1) % ports
        in_packets = counts[port, cls]
        in_bytes = counts[port, cls] * lengths[port, cls]
        if cls == 0:
            in_packets += marked[port] + short[port]
            in_bytes += marked[port] * (MIN_BYTES - 2) + short[port] * SHORT_BYTES
        out_packets = counts[source, cls]
        return {"IN_PKTS": in_packets, "IN_BYTES_LO": in_bytes, "IN_BYTES_HI": 0,
                "OUT_PKTS": out_packets, "OUT_BYTES_LO": out_packets * lengths[source, cls],
                "OUT_BYTES_HI": 0}

    for port in range(ports):
        for cls in range(CLASSES):
            for name, want in expected(port, cls).items():
                address = regs.REG_STAT_CLASS(port, cls, regs[f"REG_STAT_{name}_OFFSET"])
                seen = await check.read(address)
                check.check(seen == want, f"{name} of port {port} class {cls} at {address:#06x} "
                            f"reads {seen}, expected {want}")
        counters = {"IN_MARKED": marked[port], "OUT_DISC_MARKED": marked[(port - 2) % ports],
                    "IN_LENGTH": short[port], "OUT_DISC_ERRORED": short[(port + 1) % ports]}
        for name, offset in PORT_COUNTERS.items():
            if name == "MAX_RES":
                continue
            address = regs.REG_STAT(port, regs[f"REG_STAT_{name}_OFFSET"])
            seen = await check.read(address)
            want = counters.get(name, 0)
            check.check(seen == want, f"{name} of port {port} at {address:#06x} reads {seen}, "
                        f"expected {want}")

        # Expect a residence time that a write leaves and the first read clears
        address = regs.REG_STAT(port, regs.REG_STAT_MAX_RES_OFFSET)
        await check.write(address, 0)
        first = await check.read(address)
        env.stats.res_read_at[port] = env.cycle
        second = await check.read(address)
        env.log.info("registers: MAX_RES of output %d reads %d, then %d", port, first, second)
        check.check(0 < first <= regs.STAT_MAX_RES_MASK, f"MAX_RES of output {port} reads "
                    f"{first} after traffic")
        check.check(second == 0, f"MAX_RES of output {port} reads {second} after a read")

    await env.check_statistics()
    check.summary()
    env.finish()
