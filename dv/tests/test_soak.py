"""Soak under mixed traffic, faults and register work."""

import os
import random

import cocotb

from contain import ENABLE_RACE, everyone, near_enable_write, write_enable
from credit_tap import LossTap
from drain import SettingWatch, drain_row
from fabric_env import FabricEnv, knob
from latency import set_column
from mcq_defs import D, MODE_FOUR, MODE_TWO, XP_DEPTH
from mcq_regs import regs
from model import DELIVER, DROP_DISABLED, DROP_MARKED, DROP_PROTOCOL, words_of
from stats_model import DISABLED, MARKED, SETTLE, stat_address
from traffic import flush_queues, sparse_masks, stream

PORTS = int(os.environ.get("MCQ_NUM_PORTS", "32"))
SMALL_PORTS = 4

FOUR_REGIONS = [20, 36, 36, 36]
TWO_REGIONS = [48, 80]
TIGHT_REGIONS = [10, 30, 40, 48]
CREDIT_DELAY = 24
LOAD = 0.7
EGRESS_READY = 0.85
UNICAST_WEIGHT = 9
FAULT_RATE = 0.03
MARK_RATE = 0.01
THRESHOLDS = [1, 2, 4, 8, 15]
POLL_GAP = (8, 40)
FINAL_LIMIT = 20000

# Counters that stay at zero without ECC errors, refusals, timeouts or disabled inputs
ZERO_COUNTERS = ("IN_DISABLED", "IN_CREDIT_VIOL", "OUT_DISC_TIMEOUT", "OUT_POISONED",
                 "ECC_DATA_CORR", "ECC_DATA_UNCORR", "ECC_DESC_CORR", "ECC_DESC_UNCORR")
ZERO_TOTALS = ("REG_ECC_CORR", "REG_ECC_UNCORR", "REG_CREDIT_VIOL")
GROWING = ("IN_PROTO", "IN_MARKED", "IN_LINK_LOSS", "IN_LENGTH", "OUT_DISC_MARKED",
           "OUT_DISC_ERRORED", "OUT_DISC_DISABLED", "OUT_DISC_DRAIN")
NEVER_CAUSES = ("INT_CREDIT_VIOL", "INT_DESC_UNCORR", "INT_DATA_UNCORR", "INT_CORRECTED",
                "INT_TIMEOUT")
DISCARDS = ("OUT_DISC_MARKED", "OUT_DISC_ERRORED", "OUT_DISC_TIMEOUT", "OUT_DISC_DISABLED",
            "OUT_DISC_DRAIN")
UNCHARGED = (DROP_PROTOCOL, DROP_DISABLED)


def counter(port, name, cls=None):
    return stat_address(port, regs[f"REG_STAT_{name}_OFFSET"], cls)


# Replace a packet by one with a link or header error
# Errored packets go to store-and-forward columns only, where the specification
# discards them whole. In a cut-through column the outcome depends on whether
# the push came before the last word, which the model cannot time under load.
def faulty(env, packet, store_columns):
    rng = env.rng
    store_mask = sum(1 << column for column in store_columns)
    mask = packet.mask & store_mask or 1 << rng.choice(store_columns)
    words = words_of(packet.length)
    kind = rng.choice(("tuser", "short", "long", "gap", "crc"))
    if words < 2 and kind in ("short", "gap"):
        kind = "tuser"
    options = {"arrival": packet.arrival}
    if kind == "tuser":
        options["tuser_word"] = rng.randrange(words)
    elif kind == "short":
        options["sent_words"] = rng.randrange(1, words)
    elif kind == "long":
        options["sent_words"] = words + rng.randint(1, 3)
    elif kind == "crc":
        options["crc_ok"] = False
    made = env.new_packet(packet.src, mask, packet.cls, packet.length, **options)
    if kind == "gap":
        made.gap_after = rng.randrange(1, words)
        made.gap_cycles = rng.randint(1, 5)
    return made


def mixed(env, src, classes, start, stop, store_columns):
    """Unicast and sparse multicast of random sizes with a few faulty and marked packets."""
    ports = env.num_ports
    masks = [1 << out for out in range(ports)] * UNICAST_WEIGHT
    masks += sparse_masks(env.rng, ports, ports)
    for packet in stream(env, env.rng, src, None, "random", load=LOAD, start=start, stop=stop,
                         classes=classes, masks=masks):
        draw = env.rng.random()
        if draw < FAULT_RATE:
            packet = faulty(env, packet, store_columns)
        elif draw < FAULT_RATE + MARK_RATE:
            packet = env.new_packet(src, packet.mask, packet.cls, packet.length - 2,
                                    arrival=packet.arrival)
        yield packet


# Let packets whose header check met an enable write go either way at every output
def either_marked(env, column, since, until):
    loosened = 0
    for packet, racing in near_enable_write(env, column, since, until):
        if not racing:
            continue
        if packet.outcome == DROP_MARKED and env.model.predict(packet) == DELIVER:
            packet.outcome = DELIVER
        if packet.outcome != DELIVER:
            continue
        packet.maybe_marked = True
        for port in packet.outputs(env.num_ports):
            reasons = (MARKED, DISABLED) if port == column else (MARKED,)
            packet.discard[port] = (reasons, False)
        loosened += 1
    return loosened


async def toggle_output(env, column, hold):
    """Disable one output under load, hold it, and enable it again."""
    enables = everyone(env) & ~(1 << column)
    before, after = await write_enable(env, regs.REG_OUT_ENABLE, enables)
    env.model.out_enable = enables
    await env.cycles(ENABLE_RACE + 16)

    # Packets written before the write may still leave, later ones are marked
    # Copies that an earlier disable or enable already settled keep their reasons.
    kept = 0
    for packet in env.scoreboard.packets.values():
        if column in packet.discard or column in packet.delivered:
            continue
        if ((packet.mask >> column) & 1 and packet.outcome == DELIVER
                and packet.in_cycle is not None and packet.in_cycle < before - ENABLE_RACE):
            packet.discard[column] = (DISABLED, False)
            kept += 1
    raced = either_marked(env, column, before, after)
    env.log.info("soak: output %d disabled at link cycles %d to %d, %d packets written before, "
                 "%d raced the write", column, before, after, kept, raced)
    await env.cycles(hold)

    # Predict delivery from the write on and loosen the packets that meet it
    env.model.out_enable = everyone(env)
    before = env.cycle
    raced = either_marked(env, column, before, before)
    _, after = await write_enable(env, regs.REG_OUT_ENABLE, everyone(env))
    raced += either_marked(env, column, before, after)
    env.log.info("soak: output %d enabled again at link cycles %d to %d, %d packets raced the "
                 "write", column, before, after, raced)


class Poller:
    """Reads status and statistics registers at random while the traffic runs."""

    def __init__(self, env):
        self.env = env
        self.rng = random.Random(env.seed + 2)
        self.running = True
        self.reads = 0
        self.last = {}
        self.causes = 0
        self.task = None
        self.busy = {}
        self.spans = []

    # Rows inside a drain procedure are left out of the row checks
    def hold(self, row):
        self.busy[row] = self.env.cycle

    def release(self, row):
        self.spans.append((row, self.busy.pop(row), self.env.cycle))

    def quiet(self, start, end):
        """Rows that no drain procedure touched while the read ran."""
        rows = []
        for row in range(self.env.num_ports):
            if row in self.busy:
                continue
            if any(other == row and first <= end and start <= last
                   for other, first, last in self.spans):
                continue
            rows.append(row)
        return rows

    def start(self):
        self.task = cocotb.start_soon(self.run())

    async def stop(self):
        self.running = False
        await self.task
        self.env.log.info("soak: %d register reads during the traffic", self.reads)

    def pick(self):
        env = self.env
        port = self.rng.randrange(env.num_ports)
        cls = self.rng.randrange(D["CLASSES"])
        parameters = ((env.num_ports << regs.PARAM_PORTS_SHIFT)
                      | (XP_DEPTH << regs.PARAM_XP_WORDS_SHIFT))
        choices = [
            (regs.REG_ID, self.fixed, regs.ID_VALUE),
            (regs.REG_PARAM, self.fixed, parameters),
            (regs.REG_IN_ENABLE, self.fixed, everyone(env)),
            (regs.REG_COL_PENDING, self.fixed, 0),
            (regs.REG_GLOBAL_PENDING, self.fixed, 0),
            (regs.REG_COMMIT_ERROR, self.fixed, 0),
            (regs.REG_ROW_PENDING, self.quiet_zero, None),
            (regs.REG_DRAIN_STATUS, self.quiet_zero, None),
            (regs.REG_ROW_EPOCH, self.epochs, None),
            (regs.REG_INT_STATUS, self.status, None),
            (regs.REG_PROTO_ERRORS, self.growing, None),
            (regs[self.rng.choice(ZERO_TOTALS)], self.fixed, 0),
            (counter(port, self.rng.choice(ZERO_COUNTERS)), self.fixed, 0),
            (counter(port, self.rng.choice(GROWING)), self.growing, None),
            (counter(port, "IN_BYTES_LO", cls), self.growing, None),
            (counter(port, "OUT_BYTES_LO", cls), self.growing, None),
            (counter(port, "IN_PKTS", cls), self.in_packets, (port, cls)),
            (counter(port, "OUT_PKTS", cls), self.out_packets, (port, cls)),
        ]
        return self.rng.choice(choices)

    async def run(self):
        env = self.env
        while self.running:
            await env.cycles(self.rng.randint(*POLL_GAP))
            address, check, argument = self.pick()
            start = env.cycle
            value = await env.read_reg(address)
            self.reads += 1
            check(address, value, argument, start, env.cycle)

    def fixed(self, address, value, want, start, end):
        if value != want:
            self.env.error(f"register {address:#06x} reads {value:#x} during traffic, "
                           f"expected {want:#x}")

    def quiet_zero(self, address, value, _, start, end):
        rows = self.quiet(start, end)
        if value & sum(1 << row for row in rows):
            self.env.error(f"register {address:#06x} reads {value:#x} during traffic, rows "
                           f"{rows} were outside any drain")

    def epochs(self, address, value, _, start, end):
        rows = self.quiet(start, end)
        want = sum(self.env.adapters[row].epoch << row for row in rows)
        if value & sum(1 << row for row in rows) != want:
            self.env.error(f"ROW_EPOCH reads {value:#x} during traffic, rows {rows} "
                           f"expected {want:#x}")

    # Causes are never cleared here, so a set cause stays set
    def status(self, address, value, _, start, end):
        never = sum(regs[name] for name in NEVER_CAUSES)
        if value & never:
            self.env.error(f"INT_STATUS reads {value:#04x} during traffic, causes "
                           f"{value & never:#04x} have no event")
        if value & self.causes != self.causes:
            self.env.error(f"INT_STATUS reads {value:#04x} during traffic, causes "
                           f"{self.causes:#04x} were set before")
        self.causes |= value

    def growing(self, address, value, _, start, end):
        last = self.last.get(address, 0)
        if value < last:
            self.env.error(f"counter {address:#06x} went back from {last} to {value} during traffic")
        self.last[address] = value

    # Packets past their settle time must be counted, unsent ones never
    def in_packets(self, address, value, where, start, end):
        self.growing(address, value, where, start, end)
        port, cls = where
        lower = upper = 0
        for packet in self.env.scoreboard.packets.values():
            if packet.src != port or packet.cls != cls or packet.outcome in UNCHARGED:
                continue
            if packet.sent_cycle is not None and packet.sent_cycle <= end:
                upper += 1
            if packet.in_cycle is not None and packet.in_cycle + SETTLE <= start:
                lower += 1
        if not lower <= value <= upper:
            self.env.error(f"IN_PKTS of input {port} class {cls} reads {value} during traffic, "
                           f"expected {lower} to {upper}")

    def out_packets(self, address, value, where, start, end):
        self.growing(address, value, where, start, end)
        port, cls = where
        lower = upper = 0
        for packet in self.env.scoreboard.packets.values():
            if not (packet.mask >> port) & 1 or packet.cls != cls or packet.outcome in UNCHARGED:
                continue
            if packet.in_cycle is not None and packet.in_cycle <= end:
                upper += 1
            left = packet.delivered.get(port)
            if left is not None and left + SETTLE <= start:
                lower += 1
        if not lower <= value <= upper:
            self.env.error(f"OUT_PKTS of output {port} class {cls} reads {value} during traffic, "
                           f"expected {lower} to {upper}")


async def check_totals(env):
    """Every packet is counted once at its input, and every written copy once at its output."""
    packets = list(env.scoreboard.packets.values())
    classes = range(D["CLASSES"])
    for port in range(env.num_ports):
        sent = sum(1 for packet in packets if packet.src == port)
        counted = 0
        for cls in classes:
            counted += await env.read_reg(counter(port, "IN_PKTS", cls))
        for name in ("IN_PROTO", "IN_DISABLED"):
            counted += await env.read_reg(counter(port, name))
        copies = sum(1 for packet in packets
                     if (packet.mask >> port) & 1 and packet.outcome not in UNCHARGED)
        left = 0
        for cls in classes:
            left += await env.read_reg(counter(port, "OUT_PKTS", cls))
        for name in DISCARDS:
            left += await env.read_reg(counter(port, name))
        env.log.info("soak: port %d took %d packets and counted %d, %d copies written to its "
                     "column and %d sent or discarded", port, sent, counted, copies, left)
        if counted != sent:
            env.error(f"input {port} counted {counted} packets, {sent} were sent")
        if left != copies:
            env.error(f"output {port} sent or discarded {left} packets, {copies} were written "
                      f"to its column")


async def wait_until_cycle(env, cycle):
    if cycle > env.cycle:
        await env.cycles(cycle - env.cycle)


async def drain_tracked(env, poller, settings, row, *args, **kwargs):
    """Run the drain procedure on a row and note the mode and epoch it leaves."""
    poller.hold(row)
    drain = await drain_row(env, row, *args, **kwargs)
    poller.release(row)
    adapter = env.adapters[row]
    settings[row].append((adapter.mode, adapter.epoch))
    return drain


async def one_round(env, poller, settings, start, span, cut_columns, store_columns, stop, regions):
    """Disable and enable an output, repartition a row twice and drain another with discard."""
    rng = env.rng
    moved, emptied = rng.sample(range(env.num_ports), 2)
    disabled = rng.choice(cut_columns)
    env.log.info("soak: round from link cycle %d, row %d to repartition, row %d to drain with "
                 "discard, output %d to disable", start, moved, emptied, disabled)

    # Disable one output and enable it again
    await wait_until_cycle(env, start + span // 8)
    await toggle_output(env, disabled, span // 8)

    # Repartition one row to two classes
    await wait_until_cycle(env, start + 3 * span // 8)
    flush_queues(env, [moved])
    drain = await drain_tracked(env, poller, settings, moved, MODE_TWO, TWO_REGIONS)
    env.log.info("soak: row %d in two classes after a drain of %d link cycles", moved,
                 drain.cycles)
    env.attach(moved, mixed(env, moved, 2, env.cycle, stop, store_columns))

    # Drain another row with discard, keeping its mode
    await wait_until_cycle(env, start + span // 2)
    drain = await drain_tracked(env, poller, settings, emptied, discard=True)
    env.log.info("soak: row %d drained with discard in %d link cycles", emptied, drain.cycles)

    # Repartition the first row back to four classes
    await wait_until_cycle(env, start + 3 * span // 4)
    flush_queues(env, [moved])
    drain = await drain_tracked(env, poller, settings, moved, MODE_FOUR, regions)
    env.log.info("soak: row %d back in four classes with regions %s after a drain of %d link "
                 "cycles", moved, regions, drain.cycles)
    env.attach(moved, mixed(env, moved, 4, env.cycle, stop, store_columns))


@cocotb.test()
async def test_soak(dut):
    length = knob("MCQ_SOAK_CYCLES", 24000 if PORTS <= SMALL_PORTS else 2500)
    rounds = knob("MCQ_SOAK_ROUNDS", 2 if PORTS <= SMALL_PORTS else 1)
    env = FabricEnv(dut, seed=2501, mode=MODE_FOUR, region_sizes=FOUR_REGIONS,
                    credit_delay=CREDIT_DELAY, egress_ready=EGRESS_READY,
                    cycle_limit=3 * length + 2 * FINAL_LIMIT)
    await env.start()
    ports = env.num_ports
    rng = env.rng
    everything = list(range(ports))

    # Cut through on half the columns with random thresholds and quanta everywhere
    cut_columns = sorted(rng.sample(everything, ports // 2))
    store_columns = [column for column in everything if column not in cut_columns]
    for column in everything:
        threshold = rng.choice(THRESHOLDS) if column in cut_columns else None
        quanta = [0] + [rng.randint(1, 255) for _ in range(3)]
        await set_column(env, column, threshold, quanta)
    env.log.info("soak: cut-through columns %s with thresholds %s, store-and-forward columns %s",
                 cut_columns, [env.model.thresholds[column] for column in cut_columns],
                 store_columns)
    await env.write_reg(regs.REG_INT_ENABLE, regs.INT_MASK)

    # Lose or corrupt sideband words and follow each row's mode and epoch
    tap = LossTap(env)
    watch = SettingWatch(env, inner=tap)
    env.credit_tap = watch
    settings = [[(MODE_FOUR, adapter.epoch)] for adapter in env.adapters]

    # Start the traffic and the register reads
    start = env.cycle
    stop = start + length
    for src in everything:
        env.attach(src, mixed(env, src, 4, start, stop, store_columns))
    poller = Poller(env)
    poller.start()
    env.log.info("soak: %d link cycles of traffic in %d rounds from link cycle %d", length,
                 rounds, start)

    # Run the rounds, the last one with the smallest class regions
    span = length // rounds
    for index in range(rounds):
        regions = TIGHT_REGIONS if index == rounds - 1 else FOUR_REGIONS
        await one_round(env, poller, settings, start + index * span, span, cut_columns,
                        store_columns, stop, regions)

    # Run out the traffic, then check delivery, counts and statistics on an idle switch
    while env.cycle < stop:
        await env.cycles(min(2000, stop - env.cycle))
        env.log.info("soak: link cycle %d of %d, %d packets sent, %d copies delivered, "
                     "%d sideband words lost", env.cycle - start, length, env.scoreboard.sent,
                     env.scoreboard.delivered, tap.losses)
    await poller.stop()
    drained = await env.drain(limit=FINAL_LIMIT)
    env.log.info("soak: switch idle at link cycle %d, %d sideband words lost or corrupted, "
                 "worst healing %d link cycles", env.cycle, tap.losses, tap.worst)
    if drained:
        await check_totals(env)
    for row in everything:
        watch.expect(row, settings[row], "soak")
    env.finish()
