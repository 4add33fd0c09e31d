"""Each reset alone in mid-traffic, with an access in the first cycle after it."""

import os

import cocotb
from cocotb.triggers import RisingEdge, Timer

from fabric_env import CORE_PERIOD_PS, FabricEnv, WatchdogError, knob
from mcq_regs import regs
from model import DELIVER, DROP_ERROR, ident_of
from traffic import stream


# Run the register sweep at 32 ports only when asked, because it needs no width
PORTS = int(os.environ.get("MCQ_NUM_PORTS", "32"))
FULL_RUN = PORTS <= 4 or knob("MCQ_RESET_FULL", 0)
RESET_CYCLES = 1500 if PORTS <= 4 else 600


def start_traffic(env, length, load=0.9):
    everyone = list(range(env.num_ports))
    start = env.cycle
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=load,
                               start=start, stop=start + length))


async def wait_tready_low(env, limit=32):
    for _ in range(limit):
        await RisingEdge(env.dut.link_clk)
        if int(env.dut.s_axis_tready.value) == 0 and int(env.dut.m_axis_tvalid.value) == 0:
            return
    raise WatchdogError(f"ports still move words {limit} link cycles into the reset")


def bit(value, port):
    return (value >> port) & 1


# Flush the adapters' links after a core reset, which loses every packet on them
def flush_links(env):
    for port in range(env.num_ports):
        env.sources[port].assert_reset(True)
        env.sources[port].clear()
        env.inflight[port].clear()
        env.in_packet[port] = False
        env.in_words[port] = 0
        env.sources[port].assert_reset(False)
    env.scoreboard.core_reset()


# Restart the adapters and reopen the sideband before a core reset ends
def restart_adapters(env):
    for adapter in env.adapters:
        adapter.restart()
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()
    env.credit_open = True
    env.feeding = True
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False


def restart_links(env):
    """Restart every link at a packet boundary once a link reset is in effect.

    An open input has its packet closed as for link loss, and an open output
    loses the rest of its packet. Returns the open inputs and the packets cut
    at each open output.
    """
    # Close every open input as for link loss
    cut_inputs = []
    for port in range(env.num_ports):
        if env.in_packet[port] and env.inflight[port]:
            packet = env.inflight[port].popleft()
            packet.link_lost = True
            if packet.outcome == DELIVER:
                packet.outcome = DROP_ERROR
            cut_inputs.append(port)
            env.sources[port].assert_reset(True)
            env.sources[port].assert_reset(False)
        env.in_packet[port] = False
        env.in_words[port] = 0

    # Lose the rest of every packet an output had started
    cut_outputs = {port: env.eg_ident[port] for port in range(env.num_ports) if env.eg_in_packet[port]}
    for port in cut_outputs:
        env.sinks[port].assert_reset(True)
        env.sinks[port].assert_reset(False)
    env.scoreboard.link_reset(cut_outputs)
    return cut_inputs, cut_outputs


class FirstWords:
    """The first link cycle in which each port can move a word again after a reset."""

    def __init__(self, env, label):
        self.env = env
        self.label = label
        self.ingress = {}
        self.egress = {}

    # Sample every port until each has opened once
    async def watch(self, limit=600):
        dut = self.env.dut
        ports = range(self.env.num_ports)
        for _ in range(limit):
            await RisingEdge(dut.link_clk)
            tready = int(dut.s_axis_tready.value)
            tvalid = int(dut.s_axis_tvalid.value)
            m_tvalid = int(dut.m_axis_tvalid.value)
            m_tready = int(dut.m_axis_tready.value)
            for port in ports:
                if port not in self.ingress and bit(tready, port):
                    word = int(getattr(dut, f"s_axis_p{port}_tdata").value)
                    self.ingress[port] = ident_of(word) if bit(tvalid, port) else None
                if port not in self.egress and bit(m_tvalid, port):
                    word = int(getattr(dut, f"m_axis_p{port}_tdata").value)
                    self.egress[port] = (ident_of(word) if word else 0, bit(m_tready, port))
            if len(self.ingress) == len(ports) and len(self.egress) == len(ports):
                return

    # Check that the words taken in those cycles started packets that arrived
    def check(self):
        env = self.env
        moved = {port: ident for port, ident in self.ingress.items() if ident is not None}
        env.log.info("%s: ingress ports %s took a word in their first ready cycle (packets %s)",
                     self.label, sorted(moved), sorted(moved.values()))
        if not moved:
            env.error(f"{self.label}: no ingress port had a word waiting when tready rose")
        for port, ident in moved.items():
            packet = env.scoreboard.packets.get(ident)
            if packet is None or packet.src != port:
                env.error(f"{self.label}: input {port} took {ident} first, not the first word of its packet")
            elif packet.outcome == DELIVER and set(packet.delivered) != set(packet.outputs(env.num_ports)):
                env.error(f"{self.label}: packet {ident} taken in the first ready cycle of input {port} "
                          f"reached outputs {sorted(packet.delivered)} only")
        taken = sorted(port for port, (_, ready) in self.egress.items() if ready)
        env.log.info("%s: egress ports %s moved a word in their first valid cycle", self.label, taken)


@cocotb.test()
async def test_core_reset(dut):
    env = FabricEnv(dut, seed=701, credit_delay=8, egress_ready=0.9, cycle_limit=30000)
    await env.start()
    length = knob("MCQ_RESET_CYCLES", RESET_CYCLES)
    start_traffic(env, length)
    await env.cycles(length // 3)

    # Assert the core reset between clock edges and flush the adapters' links
    # once it takes effect, because the ports run until then
    await Timer(env.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
    env.log.info("core reset: asserted at link cycle %d", env.cycle)
    await env.assert_resets(dut.core_rst_n)
    env.feeding = False
    await wait_tready_low(env)
    flush_links(env)
    await env.cycles(env.rng.randrange(8, 40))

    # Restart the adapters so that packets wait on every port
    restart_adapters(env)

    # Release it on a core edge with a register read set up in that cycle
    first_read = cocotb.start_soon(env.read_reg(regs.REG_ID))
    await RisingEdge(dut.core_clk)
    dut.core_rst_n.value = 1
    first = FirstWords(env, "core reset")
    watcher = cocotb.start_soon(first.watch())
    await RisingEdge(dut.core_clk)
    if not (int(dut.s_apb_psel.value) and not int(dut.s_apb_penable.value)):
        env.error("core reset: no APB setup phase in the first core cycle after the release")
    waited = 0
    while not first_read.done():
        await RisingEdge(dut.core_clk)
        waited += 1
    ident = first_read.result()
    env.log.info("core reset: read in the first core cycle gives %#010x after %d cycles",
                 ident, waited)
    if ident != regs.ID_VALUE:
        env.error(f"core reset: read in the first core cycle gives {ident:#010x}")

    # Run the traffic out
    await env.wait_ready()
    await env.drain(limit=20000)
    await watcher
    first.check()
    board = env.scoreboard
    env.log.info("core reset: %d packets lost, %d cut by a filler word, %d delivered late",
                 board.lost_to_reset, board.cut_by_reset, board.late)
    env.finish()


@cocotb.test()
async def test_link_reset(dut):
    env = FabricEnv(dut, seed=702, credit_delay=8, egress_ready=0.9, cycle_limit=30000)
    await env.start()
    length = knob("MCQ_RESET_CYCLES", RESET_CYCLES)
    start_traffic(env, length)
    await env.cycles(length // 3)

    # Assert the link reset between clock edges and follow the ports until it takes effect
    await env.drop_reset_pin("link_rst_n")
    env.log.info("link reset: in effect at link cycle %d", env.cycle)
    await wait_tready_low(env)
    cut_inputs, cut_outputs = restart_links(env)
    env.log.info("link reset: inputs %s and outputs %s were inside a packet (packets %s)",
                 cut_inputs, sorted(cut_outputs), sorted(cut_outputs.values()))
    await env.cycles(env.rng.randrange(8, 40))

    # Release it and watch the first word on every port
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    dut.link_rst_n.value = 1
    first = FirstWords(env, "link reset")
    watcher = cocotb.start_soon(first.watch())
    await env.wait_ready()
    await env.drain(limit=20000)
    await watcher
    first.check()
    env.log.info("link reset: %d packets cut at egress", env.scoreboard.lost_to_reset)
    env.finish()



# Order of the outcomes as the core reset moves earlier against an access
COMPLETED, CUT, HELD = "completed before the reset", "cut by the reset", "held through the reset"


async def quarter_cycle(dut):
    await RisingEdge(dut.core_clk)
    await Timer(CORE_PERIOD_PS // 4, unit="ps")


# Assert the core reset `lead` core cycles after the setup phase of an access
# A negative lead asserts it before the access starts. From a lead of 1 on the
# switch has sampled the setup phase, so the access cannot be held by the reset.
async def start_cut_access(env, start_access, lead):
    dut = env.dut
    if lead < 0:
        await quarter_cycle(dut)
        dut.core_rst_n.value = 0
        for _ in range(-lead):
            await RisingEdge(dut.core_clk)
        return cocotb.start_soon(start_access())
    access = cocotb.start_soon(start_access())
    await quarter_cycle(dut)
    while not int(dut.s_apb_psel.value):
        await quarter_cycle(dut)
    for _ in range(lead):
        await quarter_cycle(dut)
    dut.core_rst_n.value = 0
    return access


# Hold the core reset, release it and time the completion of the access
async def finish_cut_access(env, access, what, hold=24, limit=16):
    dut = env.dut
    env.in_reset = True
    env.feeding = False
    env.credit_open = False
    before_release = None
    for cycle in range(hold):
        await RisingEdge(dut.core_clk)
        if before_release is None and access.done():
            before_release = cycle + 1
    env.scoreboard.core_reset()
    for adapter in env.adapters:
        adapter.restart()
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()

    # Release on a core edge and count core cycles to the completion
    await RisingEdge(dut.core_clk)
    dut.core_rst_n.value = 1
    waited = 0
    while not access.done():
        await RisingEdge(dut.core_clk)
        waited += 1
        if waited > limit:
            env.error(f"{what}: access still waiting {limit} core cycles after the release")
            break
    env.credit_open = True
    env.feeding = True
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    result = None
    if access.done():
        try:
            result = access.result()
        except Exception as failure:
            env.error(f"{what}: access ended with {failure!r}")
    await env.wait_ready()
    return before_release, waited, result


# Check that the outcomes move one way as the reset moves earlier
def check_order(env, what, outcomes):
    rank = {COMPLETED: 0, CUT: 1, HELD: 2}
    leads = sorted(outcomes, reverse=True)
    for later, earlier in zip(leads, leads[1:]):
        if rank[outcomes[earlier]] < rank[outcomes[later]]:
            env.error(f"{what}: {outcomes[later]} with the reset at lead {later} but "
                      f"{outcomes[earlier]} at the earlier lead {earlier}")
    env.log.info("%s: outcome by lead %s", what,
                 ", ".join(f"{lead}: {outcomes[lead]}" for lead in sorted(outcomes)))


async def test_core_reset_forwarded_access(dut):
    env = FabricEnv(dut, seed=703, credit_delay=8, cycle_limit=30000)
    await env.start()
    setting = 0xA5
    address = regs.REG_INT_ENABLE
    leads = range(-4, 4)

    # Sweep the reset across a forwarded read of a set register
    # The value read tells a read that completed before the reset took effect from
    # one that the reset cut, because the cut read returns zero.
    reads = {}
    for lead in leads:
        await env.write_reg(address, setting)
        access = await start_cut_access(env, lambda: env.read_reg(address), lead)
        done, waited, seen = await finish_cut_access(env, access, f"read at lead {lead}")
        if done is None:
            reads[lead] = HELD
        else:
            reads[lead] = COMPLETED if seen == setting else CUT
        if seen not in (0, setting) or (done is None and seen):
            env.error(f"read at lead {lead}: returned {seen}, expected 0 after the reset or "
                      f"{setting:#04x} before it")
        when = (f"{done} core cycles into the reset" if done is not None
                else f"{waited} core cycles after the release")
        env.log.info("forwarded read at lead %d: %s, returned %#04x %s", lead, reads[lead],
                     seen or 0, when)
    check_order(env, "forwarded read", reads)
    if CUT not in reads.values():
        env.error("forwarded read: no lead cut the read in its wait states")

    # Sweep the reset across a forwarded write and expect no cut write to act later
    # A write that completes after the release may have been held, so only a write
    # that completed during the reset or was started before it must leave no value.
    for lead in leads:
        access = await start_cut_access(env, lambda: env.apb.write(address, setting), lead)
        done, waited, _ = await finish_cut_access(env, access, f"write at lead {lead}")
        seen = await env.read_reg(address)
        if seen and (done is not None or lead > 0):
            env.error(f"write at lead {lead}: INT_ENABLE reads {seen:#04x} after the reset, "
                      f"although the write was not held by it")
        if seen not in (0, setting):
            env.error(f"write at lead {lead}: INT_ENABLE reads {seen:#04x}")
        env.log.info("forwarded write at lead %d: INT_ENABLE reads %#04x after the reset, "
                     "write completed %s", lead, seen,
                     f"{done} core cycles into the reset" if done is not None
                     else f"{waited} core cycles after the release")
        await env.write_reg(address, 0)

    # Expect the register to take a write after the reset
    await env.write_reg(address, setting)
    seen = await env.read_reg(address)
    if seen != setting:
        env.error(f"INT_ENABLE reads {seen:#04x} after writing {setting:#04x}")
    await env.write_reg(address, 0)

    # Run traffic after the sweep
    start_traffic(env, 400)
    await env.drain(limit=10000)
    env.finish()


if FULL_RUN:
    test_core_reset_forwarded_access = cocotb.test()(test_core_reset_forwarded_access)
