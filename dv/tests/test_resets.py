"""Each reset alone in mid-traffic, with an access in the first cycle after it."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from fabric_env import CORE_PERIOD_PS, LINK_PERIOD_PS, FabricEnv, WatchdogError, knob
from mcq_defs import D
from model import DELIVER, DROP_ERROR, ident_of
from traffic import stream


def start_traffic(env, length):
    everyone = list(range(env.num_ports))
    start = env.cycle
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.9,
                               start=start, stop=start + length))


async def wait_tready_low(env, limit=32):
    for _ in range(limit):
        await RisingEdge(env.dut.link_clk)
        if int(env.dut.s_axis_tready.value) == 0 and int(env.dut.m_axis_tvalid.value) == 0:
            return
    raise WatchdogError(f"ports still move words {limit} link cycles into the reset")


def bit(value, port):
    return (value >> port) & 1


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
    length = knob("MCQ_RESET_CYCLES", 1500)
    start_traffic(env, length)
    await env.cycles(length // 3)

    # Assert the core reset between clock edges and flush the adapters' links
    await Timer(env.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
    env.log.info("core reset: asserted at link cycle %d", env.cycle)
    dut.core_rst_n.value = 0
    env.in_reset = True
    env.feeding = False
    env.credit_open = False
    await wait_tready_low(env)
    for port in range(env.num_ports):
        env.sources[port].assert_reset(True)
        env.sources[port].clear()
        env.inflight[port].clear()
        env.in_packet[port] = False
        env.in_words[port] = 0
        env.sources[port].assert_reset(False)
    env.scoreboard.core_reset()
    await env.cycles(env.rng.randrange(8, 40))

    # Restart the adapters so that packets wait on every port
    for adapter in env.adapters:
        adapter.restart()
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()
    env.credit_open = True
    env.feeding = True
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False

    # Release it on a core edge with a register read set up in that cycle
    first_read = cocotb.start_soon(env.read_reg(D["REG_ID"]))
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
    if ident != D["ID_VALUE"]:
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
    length = knob("MCQ_RESET_CYCLES", 1500)
    start_traffic(env, length)
    await env.cycles(length // 3)

    # Assert the link reset between clock edges
    await Timer(env.rng.randrange(1, LINK_PERIOD_PS), unit="ps")
    env.log.info("link reset: asserted at link cycle %d", env.cycle)
    dut.link_rst_n.value = 0
    env.in_reset = True
    await wait_tready_low(env)

    # Restart every open input at a packet boundary, its packet closed as for link loss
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
