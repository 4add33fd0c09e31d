"""Head-of-line timeout of a packet waiting at its window head."""

import cocotb

from fabric_env import FabricEnv
from mcq_defs import MAX_BYTES
from mcq_regs import regs
from stats_model import TIMEOUT
from traffic import wait_accepted


@cocotb.test()
async def test_hol_timeout_window_head(dut):
    env = FabricEnv(dut, seed=2301, cycle_limit=30000)
    await env.start()
    ports = env.num_ports
    out = 1 % ports
    ticks = 3

    # Set the timeout and hold the output
    await env.write_reg(regs.REG_HOL_TIMEOUT, ticks)
    await env.write_reg(regs.REG_GLOBAL_COMMIT, regs.COMMIT_GO)
    env.sinks[out].pause = True

    # Fill the egress, start a second packet and queue three more behind it.
    # The fourth packet is more than a tick older than the fifth, but the
    # round robin picks the fifth once the third is discarded, so the fourth
    # expires at its window head while the fifth waits in the next register.
    sources = [0, 2 % ports, 3 % ports, 1 % ports, 0]
    gaps = [200, 200, 200, 1000, 200]
    packets = []
    for src, gap in zip(sources, gaps):
        packet = env.new_packet(src, 1 << out, 0, MAX_BYTES)
        packets.append(packet)
        env.offer(packet)
        await wait_accepted(env, [packet])
        await env.cycles(gap)
    late = packets[2:]
    for packet in late:
        packet.discard[out] = (TIMEOUT, True)
    env.log.info("timeout: output %d held with five packets, waiting for the last three to "
                 "expire", out)

    # Expect the last three discarded and their counts home while the output is held
    start = env.cycle
    for packet in late:
        adapter = env.adapters[packet.src]
        while env.cycle - start < (ticks + 3) * 1024 and not adapter.settled():
            await env.cycles(50)
        if not adapter.settled():
            env.error(f"packet {packet.ident} of input {packet.src} not discarded on timeout "
                      f"within {env.cycle - packet.in_cycle} link cycles")
        env.log.info("timeout: count of input %d home after %d link cycles", packet.src,
                     env.cycle - packet.in_cycle)

    # Release the output and expect the first two delivered
    env.sinks[out].pause = False
    await env.drain(limit=4000)
    for packet in late:
        if packet.delivered:
            env.error(f"packet {packet.ident} delivered after its timeout discard")
    env.finish()
