"""APB transfers with byte strobes, PSLVERR and wait states."""

from cocotb.triggers import FallingEdge, RisingEdge

# Wait states after which a transfer is given up
APB_LIMIT = 64


def strobe_mask(strobes):
    """Bits of the byte lanes that the strobes enable."""
    return sum(0xFF << (8 * byte) for byte in range(4) if (strobes >> byte) & 1)


async def apb_transfer(env, address, value=None, strobes=0xF, prot=0, limit=APB_LIMIT,
                       core=None):
    """Drive one transfer, a write when value is given.

    Returns read data, PSLVERR, wait states and the core edges first and last
    that bound the transfer, counted by core (a core-edge counter) when it is
    given and None otherwise. The register block sees the setup phase on edge
    first, and the master takes the data on the falling edge after edge last,
    so read data shows the state after one of the edges from first - 1 to last,
    and a write takes effect on edge last + 1. The transfer is given up after
    limit wait states. A write that the switch accepts is passed on to the
    models that follow the registers.
    """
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
        bus.pprot.value = prot
        bus.penable.value = 0
        bus.psel.value = 1
        first = last = None
        if core is not None:
            await FallingEdge(dut.core_clk)
            first = core.count + 1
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
        if core is not None:
            last = core.count
        data = int(bus.prdata.value)
        error = int(bus.pslverr.value)
        await RisingEdge(dut.core_clk)
        bus.psel.value = 0
        bus.penable.value = 0
        bus.pwrite.value = 0
        bus.pstrb.value = 0
    if write and not error:
        env.register_written(address, value, strobe_mask(strobes))
    return data, error, waits, first, last
