"""Traffic generators with load counted in word slots."""

from mcq_defs import MAX_BYTES, MIN_BYTES
from model import words_of


def random_length(rng, sizes):
    if sizes == "min":
        return MIN_BYTES
    if sizes == "max":
        return MAX_BYTES
    if sizes == "one":
        return MIN_BYTES
    if isinstance(sizes, int):
        return sizes
    return rng.randrange(MIN_BYTES, MAX_BYTES + 1, 4)


def stream(env, rng, src, destinations, sizes, load=1.0, count=None, start=0, stop=None,
           classes=1, masks=None, plane=None):
    """Packets for one input with arrivals that fill `load` of the word slots.

    `destinations` is a list of outputs drawn uniformly per packet; `masks`, when
    given, replaces it with a list of multicast masks. `classes` is a class count
    or a list of the classes to draw from.
    """
    choices = list(range(classes)) if isinstance(classes, int) else list(classes)
    time = float(start)
    made = 0
    while count is None or made < count:
        length = random_length(rng, sizes)
        if masks is not None:
            mask = rng.choice(masks)
        else:
            mask = 1 << rng.choice(destinations)
        cls = rng.choice(choices)
        arrival = int(time)
        if stop is not None and arrival >= stop:
            return
        fields = {} if plane is None else {"plane": plane}
        yield env.new_packet(src, mask, cls, length, arrival=arrival, **fields)
        made += 1
        slots = env.model.input_slots(src, words_of(length))
        if load >= 1.0:
            time += slots
        else:
            # Geometric idle time keeps the mean load at `load`
            mean_idle = slots * (1.0 / load - 1.0)
            time += slots + rng.expovariate(1.0 / mean_idle)


def sparse_masks(rng, ports, count, fanout=(2, 4)):
    """Multicast masks of a few outputs each, so multicast adds little load."""
    masks = []
    for _ in range(count):
        outputs = rng.sample(range(ports), min(ports, rng.randint(*fanout)))
        masks.append(sum(1 << port for port in outputs))
    return masks


def flush_queues(env, ports):
    """Stop the arrivals of the inputs and forget the packets their adapters still hold."""
    for port in ports:
        env.generators[port] = None
        adapter = env.adapters[port]
        adapter.voqs.clear()
        adapter.order.clear()


def send_first(env, packet):
    """Offer a packet and put its queue first in its adapter's round robin."""
    env.offer(packet)
    order = env.adapters[packet.src].order
    key = (packet.mask, packet.cls)
    order.remove(key)
    order.appendleft(key)


async def wait_accepted(env, packets, limit=500):
    """Wait until the ingress ports have taken every packet, and fail past the bound."""
    start = env.cycle
    while not all(packet.in_cycle is not None for packet in packets):
        if env.cycle - start > limit:
            env.error(f"{len(packets)} packets not accepted within {limit} link cycles")
            return
        await env.cycles(1)
