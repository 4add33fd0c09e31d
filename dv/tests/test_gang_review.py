"""Gang review cases at 8 ports."""

import cocotb

from adapter import group_count
from drain import RowDrain
from fabric_env import knob
from gang import LANES, beats_of
from mcq_defs import COUNT_MOD, MAX_BYTES, MODE_FOUR, MODE_ONE, MODE_TWO
from mcq_regs import regs
from model import class_count, words_of
from test_contain import wait_for
from test_ecc import arm, expect_cause, expect_disarmed
from test_gang_contain import LaneLoss, random_length, set_columns_of, start_load
from test_gang_traffic import ONE_GANG, describe, endpoints, gang_leaders, ganged_env, plain_ports
from traffic import wait_accepted

# Packets pushed ahead of the bad descriptor, more than a lane's egress FIFO holds
AHEAD = 8
STUCK = 2
PUSH_SETTLE = 40
HOLD_CYCLES = 400
CREDIT_SETTLE = 200


def set_crosspoints(env, src, out):
    """The four crosspoints of the set from src to out, the leader first."""
    if env.is_ganged(src) and env.is_ganged(out):
        return [(src + lane, out + lane) for lane in range(LANES)]
    if env.is_ganged(src):
        return [(src + lane, out) for lane in range(LANES)]
    return [(src, out + lane) for lane in range(LANES)]


def outstanding(env, row, column):
    return len(env.adapters[row].sizes[column][0])


def hold_output(env, out, paused):
    for lane in set_columns_of(env, out):
        env.sinks[lane].pause = paused


def check_bases(env, drain, kept):
    """Each new base is the old count plus the packets that left, which excludes the kept ones."""
    for lane, old_saved, old_sizes in zip(drain.lanes, drain.lane_saved, drain.lane_sizes):
        for column in range(env.num_ports):
            for cls in range(min(lane.classes, len(old_saved[column]))):
                left = old_sizes[column][cls]
                if cls == 0:
                    left -= kept.get((lane.port, column), 0)
                want = (old_saved[column][cls] + left) % COUNT_MOD
                seen = lane.saved[column][cls]
                if seen != want:
                    env.error(f"row {lane.port} column {column} class {cls}: count {seen} after "
                              f"the drain, expected {want}")


# Descriptor double-bit error in the leader of a set

async def stop_set(env, name, src, out):
    """Stop the set from src to out with a bad leader descriptor and return the stuck packets."""
    crosspoints = set_crosspoints(env, src, out)
    lanes = set_columns_of(env, out)

    # Queue packets ahead of the error while the output is held
    hold_output(env, out, True)
    ahead = [env.new_packet(src, 1 << out, 0, MAX_BYTES) for _ in range(AHEAD)]
    for packet in ahead:
        env.offer(packet)
    await wait_accepted(env, ahead, limit=2000)
    await env.cycles(PUSH_SETTLE)

    # Corrupt the next leader descriptor with two flipped bits
    await arm(env, src, out, regs.INJECT_TARGET_DESC, double=True)
    stuck = [env.new_packet(src, 1 << out, 0, MAX_BYTES) for _ in range(STUCK)]
    for packet in stuck:
        packet.discard[out] = (None, True)
        env.offer(packet)
    await wait_accepted(env, stuck, limit=1000)
    env.log.info("descriptor stop: %s, leader (%d, %d) armed after packets %s, stuck packets %s",
                 name, src, out, [packet.ident for packet in ahead],
                 [packet.ident for packet in stuck])

    # Release the output and expect only the packets ahead, every lane of the set then silent
    await env.cycles(100)
    hold_output(env, out, False)
    await wait_for(env, lambda: all(out in packet.delivered for packet in ahead), 2000,
                   f"{name}: packets ahead of the bad descriptor at output {out}")
    moved = [env.eg_words[lane] for lane in lanes]
    await env.cycles(HOLD_CYCLES)
    for lane, before in zip(lanes, moved):
        if env.eg_words[lane] != before:
            env.error(f"{name}: egress lane {lane} moved {env.eg_words[lane] - before} words "
                      f"with the set stopped")
    for packet in stuck:
        if packet.delivered:
            env.error(f"{name}: packet {packet.ident} behind the bad descriptor was delivered")
    env.stats.ecc_event(out, "desc_uncorr", stuck[0].sent_cycle, env.cycle)
    await expect_disarmed(env, f"{name}, leader descriptor")

    # Expect the counts of every crosspoint of the set to stay behind the stuck packets
    await wait_for(env, lambda: all(outstanding(env, row, column) <= STUCK
                                    for row, column in crosspoints), CREDIT_SETTLE,
                   f"{name}: counts of the packets ahead")
    await env.cycles(CREDIT_SETTLE)
    held = [outstanding(env, row, column) for row, column in crosspoints]
    if held != [STUCK] * LANES:
        env.error(f"{name}: crosspoints {crosspoints} hold {held} uncounted packets, expected "
                  f"{STUCK} in each")
    env.log.info("descriptor stop: %s, set %s stopped with %s packets left", name, crosspoints,
                 held)
    return stuck


async def run_neighbours(env, name, src, out):
    """Send from the set's input and into its output through every other set."""
    others = []
    for target in endpoints(env):
        if target != out:
            others.append(env.new_packet(src, 1 << target, 0, random_length(env)))
    for source in endpoints(env):
        if source != src:
            others.append(env.new_packet(source, 1 << out, 0, random_length(env)))
    for packet in others:
        env.offer(packet)
    await wait_for(env, lambda: all(packet.delivered for packet in others), 4000,
                   f"{name}: traffic beside the stopped set")
    await env.cycles(CREDIT_SETTLE)
    env.log.info("descriptor stop: %s, %d packets beside the stopped set delivered", name,
                 len(others))


async def recover_set(env, name, src, out, stuck):
    """Clear the set by a drain with discard of its row, then fill it to full credit."""
    crosspoints = set_crosspoints(env, src, out)
    drain = RowDrain(env, src, discard=True, commit=False)
    await drain.check_epoch()
    await drain.stop()
    await drain.start()
    await drain.wait()
    drain.reset_adapter()
    await drain.wait_base()
    check_bases(env, drain, {crosspoint: STUCK for crosspoint in crosspoints})
    await drain.resume()
    for packet in stuck:
        if packet.delivered:
            env.error(f"{name}: stuck packet {packet.ident} was delivered by the drain")
    env.log.info("descriptor stop: %s, row %d drained with discard in %d link cycles", name, src,
                 drain.cycles)

    # Fill the set to the adapter's full credit with the output held, so that a region not
    # restarted at its base refuses a packet
    leader_row, leader_column = crosspoints[0]
    adapter = env.adapters[leader_row]
    region = adapter.region_sizes[0]
    share = beats_of(words_of(MAX_BYTES))
    fill = [env.new_packet(src, 1 << out, 0, MAX_BYTES) for _ in range(region // share + 6)]
    hold_output(env, out, True)
    for packet in fill:
        env.offer(packet)
    await wait_for(env, lambda: adapter.free[leader_column][0] < share, 4000,
                   f"{name}: the set filled to full credit")
    await env.cycles(100)
    env.log.info("descriptor stop: %s, set filled, %d words of %d free at the leader, %d packets "
                 "queued", name, adapter.free[leader_column][0], region,
                 env.sender(src).pending())
    hold_output(env, out, False)
    await env.drain(limit=20000)


@cocotb.test()
async def test_leader_descriptor_stop(dut):
    env = await ganged_env(dut, 3801, ONE_GANG, credit_delay=8, cycle_limit=150000)
    env.stats_every_port = True
    gang = gang_leaders(env)[0]
    ports = plain_ports(env)
    cases = [("gang to gang", gang, gang)]
    if ports:
        cases += [("port to gang", ports[0], gang), ("gang to port", gang, ports[-1])]
    await env.write_reg(regs.REG_INT_STATUS, regs.INT_MASK)
    env.log.info("descriptor stop: %s, %d sets", describe(env), len(cases))

    for name, src, out in cases:
        stuck = await stop_set(env, name, src, out)
        await run_neighbours(env, name, src, out)

        # Compare every counter and cause with the set stopped
        await env.check_statistics()
        await expect_cause(env, regs.INT_DESC_UNCORR, "DESC_UNCORR")

        await recover_set(env, name, src, out, stuck)

    # Send between every pair once more
    for src in endpoints(env):
        for out in endpoints(env):
            env.offer(env.new_packet(src, 1 << out, 0, random_length(env)))
    await env.drain(limit=8000)
    env.finish()


# Sideband loss on each lane in turn

@cocotb.test()
@cocotb.parametrize(classes=[1, 2, 4])
async def test_gang_credit_loss_each_lane(dut, classes):
    mode = {1: MODE_ONE, 2: MODE_TWO, 4: MODE_FOUR}[classes]
    env = await ganged_env(dut, 3810 + classes, ONE_GANG, mode=mode, credit_delay=8,
                           cycle_limit=200000)
    gang = gang_leaders(env)[0]
    heal_limit = 2 * group_count(mode, env.num_ports)
    length = knob("MCQ_LOSS_CYCLES", 3000) // 2

    # Lose at most one word in any 2G, so that no healing word is lost too
    every = max(knob("MCQ_GANG_LOSS_EVERY", 20), heal_limit + 1)
    env.tracker.limit += heal_limit
    env.log.info("credit loss: %d classes, %d groups a row, heal limit %d link cycles, one word "
                 "in %d lost, %s", class_count(mode), group_count(mode, env.num_ports),
                 heal_limit, every, describe(env))

    for lane in range(LANES):
        port = gang + lane
        tap = LaneLoss(env, port, every)
        env.credit_tap = tap
        start_load(env, 0.9, length, classes=class_count(mode))
        await env.cycles(length)

        # Stop the losses and let the last one heal
        tap.every = 1 << 30
        await env.cycles(2 * heal_limit + 16)
        env.credit_tap = None
        await env.drain(limit=20000)
        env.log.info("credit loss: lane %d (port %d), %d words, %d lost, %d healed, worst %d "
                     "link cycles", lane, port, tap.words, tap.losses, tap.healed, tap.worst)
        if not tap.losses:
            env.error(f"credit loss: lane {lane} lost no sideband word, the run is too short")
        if tap.lost or tap.healed != tap.losses:
            env.error(f"credit loss: lane {lane} healed {tap.healed} of {tap.losses} lost words, "
                      f"groups {sorted(tap.lost)} still open")
        if tap.worst > heal_limit:
            env.error(f"credit loss: lane {lane} took {tap.worst} link cycles to heal a lost "
                      f"count, limit {heal_limit}")
    env.finish()
