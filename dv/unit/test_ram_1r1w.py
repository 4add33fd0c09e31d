# RAM wrapper unit tests

import os

import cocotb

from unit_bench import Bench, CheckError, get
from unit_defs import D

SLICE_W = 64
DEPTH = D["XP_DEPTH"]
WIDTHS = {D["RAM_W"]: "data", D["DESC_W"] + D["TAG_W"]: "descriptor"}


class RamModel:
    """1R1W RAM whose read of a row written in the same cycle returns the old row."""

    def __init__(self):
        self.rows = [None] * DEPTH
        self.read_data = None

    def clock(self, write, read):
        if read is not None:
            self.read_data = self.rows[read]
        if write is not None:
            address, data = write
            self.rows[address] = data


class RamBench(Bench):
    def __init__(self, dut, seed, max_cycles):
        super().__init__(dut, seed, max_cycles)
        self.width = len(dut.wr_data)
        self.mask = (1 << self.width) - 1
        self.model = RamModel()
        self.reads = 0
        self.checked = 0
        self.collisions = 0
        self.macros = os.environ.get("MCQ_RAM_BUILD") == "macros"

    async def start(self):
        for name in ("wr_en", "rd_en", "wr_addr", "rd_addr", "wr_data"):
            getattr(self.dut, name).value = 0
        await super().start()
        self.check_build()

    def check_build(self):
        """Fail unless the build under test is the one the bench was asked for."""
        if self.width not in WIDTHS:
            raise CheckError(f"width {self.width} is neither the data nor the descriptor RAM")
        has_slices = hasattr(self.dut, "g_slice")
        has_array = hasattr(self.dut, "mem")
        if self.macros and not has_slices:
            raise CheckError("macro build requested, but the wrapper has no macro slices")
        if not self.macros and not has_array:
            raise CheckError("behavioral build requested, but the wrapper has no array")
        build = "macro" if self.macros else "behavioral"
        self.log.info("%s build of the %s RAM, %d bits wide", build, WIDTHS[self.width],
                      self.width)

    def slices(self):
        return (self.width + SLICE_W - 1) // SLICE_W

    def macro_row(self, index, address):
        return self.dut.g_slice[index].u_macro.mem[address]

    async def clock(self, write=None, read=None):
        """Apply one cycle of writes and reads, then check the read port."""
        dut = self.dut
        dut.wr_en.value = int(write is not None)
        dut.rd_en.value = int(read is not None)
        if write is not None:
            dut.wr_addr.value = write[0]
            dut.wr_data.value = write[1]
        if read is not None:
            dut.rd_addr.value = read
            self.reads += 1
            if write is not None and write[0] == read:
                self.collisions += 1
        self.model.clock(write, read)
        await self.step()
        self.check_read()

    def check_read(self):
        expected = self.model.read_data
        if expected is None:
            return
        value = self.dut.rd_data.value
        if not value.is_resolvable:
            self.error(f"read data unknown, expected {expected:#x}")
            return
        if get(self.dut.rd_data) != expected:
            self.error(f"read data {get(self.dut.rd_data):#x}, expected {expected:#x}")
        self.checked += 1

    def random_word(self):
        return self.rng.getrandbits(self.width)

    async def fill(self):
        for address in range(DEPTH):
            await self.clock(write=(address, self.random_word()))

    def check_slices(self):
        """Compare every slice of every row with the model through the macro models."""
        for address in range(DEPTH):
            word = self.model.rows[address]
            for index in range(self.slices()):
                stored = get(self.macro_row(index, address))
                part = (word >> (index * SLICE_W)) & ((1 << SLICE_W) - 1)
                if stored != part:
                    self.error(f"row {address} slice {index}: macro holds {stored:#x}, "
                               f"expected {part:#x}")
        self.log.info("every slice of the %d rows matches the model", DEPTH)

    async def check_spare_bits(self, spare):
        """Check the spare bits are written as zeros and never reach the read data."""
        last = self.slices() - 1
        used = SLICE_W - spare
        for address in range(DEPTH):
            stored = get(self.macro_row(last, address))
            if stored >> used:
                self.error(f"row {address}: spare bits hold {stored >> used:#x}, expected zero")

        # Set the spare bits of a few rows behind the wrapper and read the rows
        rows = self.rng.sample(range(DEPTH), 16)
        for address in rows:
            handle = self.macro_row(last, address)
            handle.value = get(handle) | (((1 << spare) - 1) << used)
        await self.clock()
        for address in rows:
            await self.clock(read=address)
        await self.clock()
        self.log.info("spare bits zero in every row and hidden from %d reads", len(rows))


async def start_bench(dut, seed, max_cycles):
    bench = RamBench(dut, seed, max_cycles)
    await bench.start()
    return bench


@cocotb.test()
async def ram_random(dut):
    """Random writes and reads against the model, with frequent collisions."""
    bench = await start_bench(dut, 101, 20000)
    bench.log.info("filling the %d rows", DEPTH)
    await bench.fill()
    rng = bench.rng
    bench.log.info("running 8000 cycles of random traffic")
    for _ in range(8000):
        write = None
        read = None
        if rng.random() < 0.7:
            write = (rng.randrange(DEPTH), bench.random_word())
        if rng.random() < 0.7:
            if write is not None and rng.random() < 0.25:
                read = write[0]
            else:
                read = rng.randrange(DEPTH)
        await bench.clock(write, read)
    await bench.clock()
    bench.log.info("%d reads checked, %d of them of the row written in the same cycle",
                   bench.checked, bench.collisions)
    if bench.collisions < 500:
        bench.error(f"only {bench.collisions} reads of a row written in the same cycle")
    bench.finish()


@cocotb.test()
async def ram_same_cycle(dut):
    """A read of the row being written returns the old row, the next read the new one."""
    bench = await start_bench(dut, 102, 4000)
    await bench.fill()
    rng = bench.rng
    for round_index in range(64):
        address = rng.randrange(DEPTH)
        old = bench.model.rows[address]
        new = bench.random_word() ^ old
        await bench.clock(write=(address, new), read=address)
        if get(dut.rd_data) != old:
            bench.error(f"row {address}: same-cycle read returned {get(dut.rd_data):#x}, "
                        f"old row {old:#x}")

        # Hold the output while no read is issued
        for _ in range(rng.randint(1, 3)):
            await bench.clock(write=(rng.randrange(DEPTH), bench.random_word()))
        if round_index % 2 == 0:
            await bench.clock(read=address)
    bench.log.info("%d same-cycle reads checked", bench.collisions)
    bench.finish()


@cocotb.test()
async def ram_last_slice(dut):
    """The top bits of each row, which fall in the last 64-bit slice, are kept."""
    bench = await start_bench(dut, 103, 4000)
    await bench.fill()
    slices = bench.slices()
    low = (slices - 1) * SLICE_W
    spare = slices * SLICE_W - bench.width
    top_mask = bench.mask ^ ((1 << low) - 1)
    bench.log.info("%d slices, bits %d to %d in the last one, %d spare bits", slices, low,
                   bench.width - 1, spare)

    # Write the top bits alone, then every bit but the top ones
    patterns = [top_mask, bench.mask ^ top_mask, bench.mask, 1 << (bench.width - 1)]
    for index, pattern in enumerate(patterns):
        await bench.clock(write=(index, pattern))
    for index in range(len(patterns)):
        await bench.clock(read=index)
    await bench.clock()

    if bench.macros:
        bench.check_slices()
        if spare:
            await bench.check_spare_bits(spare)
        else:
            bench.log.info("no spare bits at this width")
    else:
        bench.log.info("behavioral build: no slices, the top bits were checked at the port")
    bench.finish()
