"""Scoreboard for in-order, exactly-once delivery per input, output and class."""

from collections import Counter, defaultdict, deque

from marking import mark_of, with_mark
from model import (DELIVER, DELIVER_ERRORED, DROP_DISABLED, DROP_PROTOCOL, MAYBE, OPTIONAL,
                   errored_frame, header_variants, ident_of, residence_of, stamped_header,
                   with_residence)

DELIVERED = (DELIVER, DELIVER_ERRORED)


class Scoreboard:

    def __init__(self, num_ports, model=None):
        self.num_ports = num_ports
        self.model = model
        self.flows = defaultdict(deque)
        self.packets = {}
        self.errors = []
        self.sent = 0
        self.delivered = 0
        self.dropped = Counter()
        self.lost_to_reset = 0
        self.cut_by_reset = 0
        self.late = 0
        self.before_reset = {}
        self.cut = defaultdict(set)
        self.aliases = {}
        self.stamped = 0
        self.congested = 0

    def error(self, text):
        self.errors.append(text)

    # Record a packet in the order its adapter sent it
    def expect(self, packet):
        self.sent += 1
        self.packets[packet.ident] = packet
        if packet.outcome in (DROP_PROTOCOL, DROP_DISABLED):
            self.dropped[packet.outcome] += 1
            return
        for port in packet.outputs(self.num_ports):
            self.flows[(packet.src, port, packet.cls)].append(packet)

    def outcome_at(self, packet, port):
        return self.model.outcome_at(packet, port) if self.model else packet.outcome

    def outstanding(self):
        return sum(1 for key, flow in self.flows.items() for packet in flow
                   if self.outcome_at(packet, key[1]) in DELIVERED)

    # Match one egress frame against the head of its flow
    def egress(self, port, frame, cycle):
        words = list(frame.tdata)
        tuser = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(words)
        if not words:
            self.error(f"output {port}: empty frame")
            return
        ident = ident_of(words[0])
        packet = self.aliases.get(ident) or self.packets.get(ident)
        if packet is None:
            self.error(f"output {port}: unknown packet, first word {words[0]:#066x}")
            return
        where = f"output {port}: packet {packet.ident} from input {packet.src} class {packet.cls}"
        if packet.ident in self.before_reset:
            self._after_core_reset(port, packet, words, tuser, where)
            return
        if not (packet.mask >> port) & 1:
            self.error(f"{where} is outside its mask {packet.mask:#x}")
            return
        flow = self.flows[(packet.src, port, packet.cls)]
        while flow and flow[0] is not packet and self.outcome_at(flow[0], port) not in DELIVERED:
            self.dropped[flow.popleft().outcome] += 1
        if not flow or flow[0] is not packet:
            if port in packet.delivered:
                self.error(f"{where} delivered twice")
            elif packet in flow:
                self.error(f"{where} out of order, expected packet {flow[0].ident} first")
                flow.remove(packet)
            else:
                self.error(f"{where} not expected on this flow")
            return
        flow.popleft()
        packet.delivered[port] = cycle
        if tuser[-1]:
            packet.poisoned.add(port)
        self.delivered += 1
        outcome = self.outcome_at(packet, port)
        if outcome == MAYBE:
            outcome = DELIVER
        if port in packet.altered:
            stored, poisoned = packet.altered[port]
            self._altered(words, tuser, self._pick(packet, port, words, stored, cycle), poisoned,
                          where)
            return
        if outcome == DELIVER_ERRORED:
            self._errored(words, tuser,
                          self._pick(packet, port, words, errored_frame(packet), cycle), where)
            return
        if outcome != DELIVER and outcome not in OPTIONAL:
            self.error(f"{where} delivered, model predicts drop ({outcome})")
            return
        expected = self._pick(packet, port, words, packet.words[:packet.declared_words], cycle)
        if len(words) != len(expected):
            self.error(f"{where}: {len(words)} words, expected {len(expected)}")
        for index, (seen, want) in enumerate(zip(words, expected)):
            if seen != want:
                self.error(f"{where}: word {index} is {seen:#066x}, expected {want:#066x}")
                break
        if any(tuser):
            self.error(f"{where}: tuser {tuser}, expected all zero")

    # Choose the stamped or the sent header, as the copy's stamp decision allows
    def _pick(self, packet, port, words, expected, cycle=None):
        # Take the residence field as delivered where stamping may be on, for the
        # residence checker to hold against the port times
        expected = list(expected)
        if expected and words:
            packet.residence_seen[port] = residence_of(words[0])
            if packet.residence is not False:
                expected[0] = with_residence(expected[0], residence_of(words[0]))
            expected[0] = self._mark(packet, port, words[0], expected[0], cycle)
        variants = header_variants(packet, port, expected)
        chosen = variants[-1]
        for variant in variants:
            if variant[:1] == list(words[:1]):
                chosen = variant
        # Record the decision seen, None where the sent field already held the row
        if expected and words:
            stamped = stamped_header(expected[0], packet.src)
            if stamped == expected[0]:
                seen = None
            else:
                seen = True if words[0] == stamped else False if words[0] == expected[0] else None
            packet.stamped_seen[port] = seen
            wanted = packet.stamp.get(port, packet.stamp.get(None, False))
            if seen or (seen is None and wanted and words[0] == stamped):
                self.stamped += 1
        return chosen

    # Set the mark bit that the switch adds, as predicted, or as seen where marking may be on
    def _mark(self, packet, port, seen, want, cycle):
        sent = mark_of(want)
        decided = packet.congested.get(port)
        if decided is None:
            first = packet.sent_cycle if packet.sent_cycle is not None else 0
            last = cycle if cycle is not None else first
            if self.model is not None and self.model.marking_possible(port, first, last):
                decided = bool(mark_of(seen))
                packet.congested_seen[port] = None if sent else decided
            else:
                packet.congested_seen[port] = False
        else:
            packet.congested_seen[port] = decided
        if packet.congested_seen[port]:
            self.congested += 1
        return with_mark(want, bool(decided))

    def _errored(self, words, tuser, expected, where):
        if words != expected:
            self.error(f"{where}: errored packet of {len(words)} words differs from the "
                       f"{len(expected)} words expected")
        if not tuser[-1] or any(tuser[:-1]):
            self.error(f"{where}: tuser {tuser}, expected high on the last word only")

    # Compare a packet that an injected memory error changed on its way
    def _altered(self, words, tuser, expected, poisoned, where):
        if words != expected:
            for index, (seen, want) in enumerate(zip(words, expected)):
                if seen != want:
                    self.error(f"{where}: word {index} is {seen:#066x}, expected {want:#066x}")
                    break
            else:
                self.error(f"{where}: {len(words)} words, expected {len(expected)}")
        want_tuser = [0] * (len(expected) - 1) + [1 if poisoned else 0]
        if list(tuser) != want_tuser:
            self.error(f"{where}: tuser {list(tuser)}, expected {want_tuser}")

    def core_reset(self):
        """A core reset loses every packet still in the switch, or cuts it at egress."""
        for flow in self.flows.values():
            while flow:
                packet = flow.popleft()
                self.before_reset[packet.ident] = packet
                if packet.outcome == DELIVER:
                    self.lost_to_reset += 1

    def _after_core_reset(self, port, packet, words, tuser, where):
        expected = packet.words[:packet.declared_words]
        if packet.outcome != DELIVER:
            self.error(f"{where} delivered across a core reset, model predicts drop")
        elif words == expected and not any(tuser):
            self.late += 1
            self.lost_to_reset -= 1
        elif (len(words) <= len(expected) and words[-1] == 0 and tuser[-1]
              and words[:-1] == expected[:len(words) - 1] and not any(tuser[:-1])):
            self.cut_by_reset += 1
        else:
            self.error(f"{where} across a core reset is neither whole nor ended by a filler word "
                       f"({len(words)} words of {len(expected)}, last word {words[-1]:#x}, "
                       f"tuser {list(tuser)})")

    def link_reset(self, cuts):
        """A link reset cuts the packet that each output had started, by output and ident."""
        for port, ident in cuts.items():
            packet = self.packets.get(ident)
            flow = self.flows[(packet.src, port, packet.cls)] if packet else None
            if packet is None or packet not in flow:
                self.error(f"output {port}: packet {ident} cut by a link reset was not expected")
                continue
            flow.remove(packet)
            self.cut[ident].add(port)
            if packet.outcome == DELIVER:
                self.lost_to_reset += 1
            else:
                self.dropped[packet.outcome] += 1

    def finish(self):
        for key, flow in self.flows.items():
            while flow:
                packet = flow.popleft()
                if self.outcome_at(packet, key[1]) in DELIVERED:
                    self.error(f"packet {packet.ident} from input {key[0]} class {key[2]} "
                               f"never reached output {key[1]}")
                else:
                    self.dropped[packet.outcome] += 1
