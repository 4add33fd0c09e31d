"""Containment helpers shared by the tests."""

from model import DELIVER, ident_of
from stats_model import DISABLED, MARKED

# Link cycles before an enable write in which a header may see either setting
ENABLE_RACE = 32

# Link cycles after an output disable by which the column has reached a packet
# boundary and the 16-word egress FIFO has emptied at full egress rate
DISABLE_SETTLE = 64


class HeldSink:
    """Stands in for an egress sink, so the test reads the real one itself."""

    def empty(self):
        return True


def everyone(env):
    return (1 << env.num_ports) - 1


async def write_enable(env, address, value):
    """Write a port enable register and return the link cycles around the write."""
    before = env.cycle
    await env.write_reg(address, value)
    return before, env.cycle


def column_outstanding(env, column):
    return sum(len(queue) for adapter in env.adapters for queue in adapter.sizes[column])


# List the packets to a column sent by `until`, each with whether its header
# check may have met an enable write at `since`
def near_enable_write(env, column, since, until):
    for packet in env.scoreboard.packets.values():
        if not (packet.mask >> column) & 1 or packet.sent_cycle is None:
            continue
        if packet.sent_cycle > until:
            continue
        yield packet, packet.in_cycle is None or packet.in_cycle >= since - ENABLE_RACE


# Split the packets to a disabled output by when their header was checked
def classify_disable(env, column, before, after):
    kept = raced = 0
    for packet, racing in near_enable_write(env, column, before, after):
        if not racing:
            if packet.outcome == DELIVER:
                packet.discard[column] = (DISABLED, False)
                kept += 1
            continue
        if packet.outcome == DELIVER:
            packet.discard[column] = ((MARKED, DISABLED), False)
            packet.maybe_marked = True
            raced += 1
    return kept, raced


# Read the frames of a held output and feed whole packets to the scoreboard
def settle_held_output(env, column, sink, reason):
    whole = ended = 0
    for frame in iter(lambda: None if sink.empty() else sink.recv_nowait(compact=False), None):
        words = list(frame.tdata)
        tuser = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(words)
        packet = env.scoreboard.packets.get(ident_of(words[0]))
        if packet is not None and words == packet.words[:packet.declared_words] and not any(tuser):
            env.scoreboard.egress(column, frame, env.cycle)
            whole += 1
            continue
        if packet is None or words[-1] != 0 or not tuser[-1] or any(tuser[:-1]):
            env.error(f"output {column}: frame of {len(words)} words after the release is "
                      f"neither a whole packet nor one ended by a filler word")
            continue
        if words[:-1] != packet.words[:len(words) - 1]:
            env.error(f"output {column}: packet {packet.ident} ended by a filler word has "
                      f"wrong words before it")
        packet.discard[column] = (reason, True)
        ended += 1
        env.log.info("output %d: packet %d ended by a filler word after %d words", column,
                     packet.ident, len(words) - 1)
    return whole, ended
