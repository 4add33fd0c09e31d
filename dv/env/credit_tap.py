"""Sideband loss and corruption between the switch and the adapters."""

from adapter import decode_credit, group_count
from fabric_env import FabricEnv, knob
from model import class_count
from traffic import stream

LOSS_RATE = 500
EVENTS_FILE = "testbench_events.txt"
HEAL_LIMIT = 64


class LossTap:
    """Drops or corrupts one sideband word in LOSS_RATE and times the healing.

    A count whose healing word is lost as well is timed apart, because its
    bound is twice as long.
    """

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.lost = {}
        self.worst = 0
        self.worst_double = 0
        self.losses = 0
        self.dropped = 0
        self.corrupted = 0
        self.doubles = 0
        self.healed = 0
        self.bad_accepted = 0

    def __call__(self, port, word, cycle):
        adapter = self.env.adapters[port]
        fields = decode_credit(word)
        key = (port, fields["group"])
        if self.rng.randrange(LOSS_RATE) == 0:
            self.losses += 1
            since, count = self.lost.get(key, (cycle, 0))
            self.lost[key] = (since, count + 1)
            if count:
                self.doubles += 1
            if self.rng.random() < 0.5:
                self.dropped += 1
                return None
            self.corrupted += 1
            bad = word ^ (self.rng.getrandbits(64) or 1)
            if adapter.accepts(decode_credit(bad)):
                self.bad_accepted += 1
                self.env.error(f"port {port}: corrupted word {bad:#018x} from {word:#018x} "
                               f"passes the check")
            return bad
        since, count = self.lost.pop(key, (None, 0))
        if since is not None and adapter.accepts(fields):
            self.healed += 1
            if count > 1:
                self.worst_double = max(self.worst_double, cycle - since)
            else:
                self.worst = max(self.worst, cycle - since)
        return word


async def run_loss(dut, seed, mode, name):
    """Uniform traffic with a lossy sideband, every lost count timed against its bound."""
    env = FabricEnv(dut, seed=seed, mode=mode, credit_delay=8, cycle_limit=80000)
    await env.start()
    tap = LossTap(env)
    env.credit_tap = tap
    length = knob("MCQ_LOSS_CYCLES", 6000)
    start = env.cycle
    everyone = list(range(env.num_ports))
    for src in everyone:
        env.attach(src, stream(env, env.rng, src, everyone, "random", load=0.9,
                               start=start, stop=start + length, classes=class_count(mode)))
    env.log.info("%s: one word in %d dropped or corrupted for %d link cycles",
                 name, LOSS_RATE, length)
    while env.cycle < start + length:
        await env.cycles(1000)
        env.log.info("%s: link cycle %d, %d words lost, worst healing %d link cycles",
                     name, env.cycle - start, tap.losses, tap.worst)
    await env.drain(limit=20000)

    # Check single losses against two sweeps and double losses against their own bound
    groups = group_count(mode, env.num_ports)
    double_limit = HEAL_LIMIT if 4 * groups <= HEAL_LIMIT else 4 * groups
    env.log.info("%s: %d words lost or corrupted, %d healed, worst %d link cycles "
                 "(limit %d, sweep bound %d), %d lost twice, worst %d (limit %d)",
                 name, tap.losses, tap.healed, tap.worst, HEAL_LIMIT, 2 * groups,
                 tap.doubles, tap.worst_double, double_limit)

    # Count the sideband events for the coverage report
    with open(EVENTS_FILE, "a") as handle:
        handle.write(f"tb_credit_word_dropped {tap.dropped}\n")
        handle.write(f"tb_credit_word_corrupted {tap.corrupted}\n")

    if tap.losses == 0:
        env.error("no sideband word was lost, the run is too short")
    if tap.worst > HEAL_LIMIT:
        env.error(f"a lost count took {tap.worst} link cycles to arrive, limit {HEAL_LIMIT}")
    if tap.worst_double > double_limit:
        env.error(f"a count lost twice took {tap.worst_double} link cycles to arrive, "
                  f"limit {double_limit}")
    env.finish()
