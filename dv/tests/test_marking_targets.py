"""Latency targets with congestion marking on."""

import random

import cocotb

from fabric_env import FabricEnv, knob
from latency import LatencyMonitor, set_columns, summary
from marking import THRESHOLD_ALWAYS, THRESHOLD_NEVER, mark_decision
from mcq_defs import CLASSES, MODE_FOUR
from test_classes import CLASS0_LIMIT, CREDIT_DELAY, FOUR_REGIONS, class0_probes
from test_latency import CUT_THROUGH_LIMIT, permutation_rounds, shifts
from test_marking import column_setting, region_of, set_marks

# Class 0 thresholds by column. Against the 20-word class 0 region they mark
# probes of 5 words or more, every probe, probes of 10 words, none, probes of
# 3 words or more, none (a full region), probes of 8 words or more, and none.
CLASS0_THRESHOLDS = [4, 0, 8, THRESHOLD_NEVER, 2, 16, 6, 31]

# Thresholds of classes 1 to 3 by column
LOADED_THRESHOLDS = [[2, 8, 0], [0, THRESHOLD_NEVER, 4], [12, 1, 31], [6, 0, 16]]


def loaded_thresholds(column):
    return [CLASS0_THRESHOLDS[column % len(CLASS0_THRESHOLDS)]] + \
        LOADED_THRESHOLDS[column % len(LOADED_THRESHOLDS)]


def predict_limits(env, packet):
    """Predict the mark at every output whose threshold leaves nothing to timing."""
    for port in packet.outputs(env.num_ports):
        thresholds, enabled = column_setting(env, port)
        threshold = thresholds[packet.cls]
        if not enabled or threshold >= THRESHOLD_NEVER:
            packet.congested[port] = False
        elif threshold == THRESHOLD_ALWAYS:
            packet.congested[port] = True


def predict_probe(env, packet):
    """Predict the mark of a class 0 probe from its own words.

    The columns stay in store-and-forward, so every word of the probe is
    written before its first word is read. Only one probe at a time goes to
    an output and class 0 carries nothing else, so the probe is all that its
    class holds in the crosspoint.
    """
    out = packet.outputs(env.num_ports)[0]
    thresholds, enabled = column_setting(env, out)
    region = region_of(env, packet.src, 0)
    packet.congested[out] = mark_decision(packet.declared_words, region, thresholds[0], enabled)


def marked_copies(packets):
    return sum(1 for packet in packets for decided in packet.congested_seen.values() if decided)


@cocotb.test()
async def test_marking_cut_through_pairs(dut):
    rounds = knob("MCQ_LATENCY_ROUNDS", 8)
    env = FabricEnv(dut, seed=4301, credit_delay=8, cycle_limit=20000 + 3000 * rounds)
    await env.start()
    monitor = LatencyMonitor(env)

    # Mark every packet at every output, then cut through at threshold 1
    for column in range(env.num_ports):
        await set_marks(env, column, [THRESHOLD_ALWAYS] * CLASSES, True)
    await set_columns(env, 1)
    env.log.info("marking latency: threshold 1, marking on with threshold 0 for every class, "
                 "%d permutation rounds of 10-word packets", len(shifts(env.num_ports, rounds)))

    # Time every pair, each packet expected with the mark bit set
    samples = await permutation_rounds(env, monitor, rounds,
                                       prepare=lambda packet: predict_limits(env, packet))
    delays = [delay for delay, _, _ in samples]
    pairs = {(src, out) for _, src, out in samples}
    env.log.info("marking latency: %s", summary(delays))
    env.log.info("marking latency: %d distinct pairs of %d timed", len(pairs),
                 env.num_ports * env.num_ports)
    if samples:
        delay, src, out = max(samples)
        env.log.info("marking latency: worst pair input %d to output %d, %.1f core cycles "
                     "(target %d)", src, out, delay, CUT_THROUGH_LIMIT)
        if delay > CUT_THROUGH_LIMIT:
            env.error(f"cut-through latency {delay:.1f} core cycles with marking on, "
                      f"target {CUT_THROUGH_LIMIT}")
    else:
        env.error("marking latency: no pair timed")

    # Expect every copy to have been judged marked
    packets = list(env.scoreboard.packets.values())
    marked = marked_copies(packets)
    copies = env.scoreboard.delivered
    env.log.info("marking latency: %d copies delivered, %d marked", copies, marked)
    if marked != copies:
        env.error(f"marking latency: {marked} marked copies of {copies}, expected all")
    monitor.stop()
    env.finish()


@cocotb.test()
async def test_marking_class0_bound(dut):
    env = FabricEnv(dut, seed=4302, mode=MODE_FOUR, region_sizes=FOUR_REGIONS,
                    credit_delay=CREDIT_DELAY, cycle_limit=200000)
    await env.start()
    monitor = LatencyMonitor(env)

    # Turn marking on in every column with mixed thresholds, store-and-forward kept
    for column in range(env.num_ports):
        await set_marks(env, column, loaded_thresholds(column), True)

    # Predict the probes from their words, and the load where the threshold decides alone
    def predict(packet):
        if packet.cls == 0:
            predict_probe(env, packet)
        else:
            predict_limits(env, packet)

    sent, delays = await class0_probes(env, monitor, random.Random(4302), prepare=predict)

    # Report the marks of the probes and of the load
    probes = [packet for packet, _ in sent]
    predicted = sum(1 for packet, out in sent if packet.congested.get(out))
    loaded = [packet for packet in env.scoreboard.packets.values() if packet.cls != 0]
    exact = sum(1 for packet in loaded for port in packet.delivered if port in packet.congested)
    copies = sum(len(packet.delivered) for packet in loaded)
    env.log.info("marking class 0: %d probes, %d of them marked as predicted",
                 len(probes), predicted)
    env.log.info("marking class 0: %d copies of classes 1 to 3, %d marked, %d decided by their "
                 "threshold alone and the rest taken as seen", copies, marked_copies(loaded), exact)
    if delays:
        env.log.info("marking class 0: worst %.1f, mean %.1f core cycles over %d probes "
                     "(limit %d)", max(delays), sum(delays) / len(delays), len(delays),
                     CLASS0_LIMIT)
    monitor.stop()
    env.finish()
