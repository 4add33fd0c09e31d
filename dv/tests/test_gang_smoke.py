"""Gang smoke test: a few packets through one gang with its lanes skewed."""

import cocotb

from fabric_env import knob
from gang import LANES
from mcq_defs import CLASSES, MODE_FOUR
from test_gang_traffic import ONE_GANG, describe, gang_leaders, ganged_env
from traffic import stream

SIZES = ("min", "max", "random")

# Lane delays in link cycles, fixed and then drawn again for every packet
SKEWS = ([0, 2, 4, 1], [4, 0, 3, 0], "random")


@cocotb.test()
async def test_gang_smoke(dut):
    env = await ganged_env(dut, 3171, ONE_GANG, mode=MODE_FOUR, credit_delay=8,
                           egress_ready=0.9, cycle_limit=20000)
    count = knob("MCQ_GANG_SMOKE_PACKETS", 4)
    gang = gang_leaders(env)[0]
    env.log.info("gang smoke: %s, %d packets per size and skew in %d classes", describe(env),
                 count, CLASSES)

    # Send each size with each skew, from the gang to itself
    for sizes in SIZES:
        for skew in SKEWS:
            env.set_lane_skew(gang // LANES, skew)
            env.attach(gang, stream(env, env.rng, gang, [gang], sizes, count=count,
                                    start=env.cycle, classes=CLASSES))
            await env.drain(limit=4000, statistics=False)
            env.log.info("gang smoke: %s sizes with lanes skewed %s drained at link cycle %d",
                         sizes, skew, env.cycle)

    # Compare the counters once the last packet is home
    await env.check_statistics()
    classes = sorted({packet.cls for packet in env.scoreboard.packets.values()})
    env.log.info("gang smoke: %d packets in classes %s", len(env.scoreboard.packets), classes)
    if len(classes) < 2:
        env.error(f"gang smoke: packets sent in classes {classes} only")
    env.finish()
