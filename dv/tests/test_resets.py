"""Each reset alone in mid-traffic, with an access in the first cycle after it."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from fabric_env import CORE_PERIOD_PS, FabricEnv, WatchdogError, knob
from mcq_defs import D
from model import DELIVER, DROP_ERROR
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
    env.feeding = False
    env.credit_open = False
    await wait_tready_low(env)
    env.in_reset = True
    for port in range(env.num_ports):
        env.sources[port].assert_reset(True)
        env.sources[port].clear()
        env.inflight[port].clear()
        env.in_packet[port] = False
        env.in_words[port] = 0
        env.sources[port].assert_reset(False)
    env.scoreboard.core_reset()
    await env.cycles(env.rng.randrange(8, 40))

    # Release it with packets waiting on every port and a register read queued
    for adapter in env.adapters:
        adapter.restart()
    for sink in env.credit_sinks:
        while not sink.empty():
            sink.recv_nowait()
    env.credit_open = True
    env.feeding = True
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    await RisingEdge(dut.core_clk)
    dut.core_rst_n.value = 1
    ident = await env.read_reg(D["REG_ID"])
    env.log.info("core reset: released, first read gives %#010x", ident)
    if ident != D["ID_VALUE"]:
        env.error(f"read in the first core cycle after reset gives {ident:#010x}")
    await env.wait_ready()
    await env.drain(limit=20000)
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

    # Assert the link reset and restart every port at a packet boundary
    env.log.info("link reset: asserted at link cycle %d", env.cycle)
    dut.link_rst_n.value = 0
    await wait_tready_low(env)
    env.in_reset = True
    cut_inputs = []
    for port in range(env.num_ports):
        if env.in_packet[port] and env.inflight[port]:
            packet = env.inflight[port].popleft()
            if packet.outcome == DELIVER:
                packet.outcome = DROP_ERROR
            cut_inputs.append(port)
            env.sources[port].assert_reset(True)
            env.sources[port].assert_reset(False)
        env.in_packet[port] = False
        env.in_words[port] = 0
    cut_outputs = [port for port in range(env.num_ports) if env.eg_in_packet[port]]
    for port in cut_outputs:
        env.sinks[port].assert_reset(True)
        env.sinks[port].assert_reset(False)
    env.scoreboard.link_reset(cut_outputs)
    env.log.info("link reset: inputs %s and outputs %s were inside a packet", cut_inputs, cut_outputs)
    await env.cycles(env.rng.randrange(8, 40))
    env.eg_in_packet = [False] * env.num_ports
    env.in_reset = False
    dut.link_rst_n.value = 1
    await env.wait_ready()
    await env.drain(limit=20000)
    env.log.info("link reset: %d packets cut at egress", env.scoreboard.lost_to_reset)
    env.finish()
