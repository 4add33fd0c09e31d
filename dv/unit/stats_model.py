# Statistics register model

from unit_defs import D, regs

CLASSES = D["CLASSES"]
STAT_MASK = (1 << D["STAT_W"]) - 1
BYTES_MASK = (1 << D["BYTES_W"]) - 1
STAMP_MASK = (1 << D["STAMP_W"]) - 1
STAT_BASE = regs.REG_STAT_BASE
STAT_STRIDE = regs.REG_STAT_STRIDE
CLASS_STRIDE = regs.REG_STAT_CLASS_STRIDE

# Per-port counters at 0x80 and up, in offset order
EVENT_NAMES = [
    "IN_PROTO", "IN_DISABLED", "IN_MARKED", "IN_CREDIT_VIOL", "IN_LINK_LOSS", "IN_LENGTH",
    "OUT_DISC_MARKED", "OUT_DISC_ERRORED", "OUT_DISC_TIMEOUT", "OUT_DISC_DISABLED",
    "OUT_DISC_DRAIN", "OUT_POISONED", "MAX_RES", "ECC_DATA_CORR", "ECC_DATA_UNCORR",
    "ECC_DESC_CORR", "ECC_DESC_UNCORR", "IN_PLANE",
]
EVENT_OFFSET = {name: regs[f"REG_STAT_{name}_OFFSET"] for name in EVENT_NAMES}
EVENT_NAMES.append("OUT_CONGESTED")
EVENT_OFFSET["OUT_CONGESTED"] = D["REG_STAT_OUT_CONGESTED"]

CLASS_FIELDS = {
    regs.REG_STAT_IN_PKTS_OFFSET: ("in_pkts", None),
    regs.REG_STAT_IN_BYTES_LO_OFFSET: ("in_bytes", "low"),
    regs.REG_STAT_IN_BYTES_HI_OFFSET: ("in_bytes", "high"),
    regs.REG_STAT_OUT_PKTS_OFFSET: ("out_pkts", None),
    regs.REG_STAT_OUT_BYTES_LO_OFFSET: ("out_bytes", "low"),
    regs.REG_STAT_OUT_BYTES_HI_OFFSET: ("out_bytes", "high"),
}

DISCARD_NAMES = {
    D["DISC_MARKED"]: "OUT_DISC_MARKED",
    D["DISC_ERRORED"]: "OUT_DISC_ERRORED",
    D["DISC_DISABLED"]: "OUT_DISC_DISABLED",
    D["DISC_DRAIN"]: "OUT_DISC_DRAIN",
    D["DISC_TIMEOUT"]: "OUT_DISC_TIMEOUT",
}

GLOBAL_NAMES = {
    regs.REG_ECC_CORR: "ECC_CORR",
    regs.REG_ECC_UNCORR: "ECC_UNCORR",
    regs.REG_CREDIT_VIOL: "CREDIT_VIOL",
    regs.REG_PROTO_ERRORS: "PROTO_ERRORS",
}


class Events:
    """The events of one cycle, as the rows and columns report them."""

    def __init__(self, ports):
        self.ports = ports
        self.packet_in = {}        # row -> (class, bytes)
        self.protocol = set()
        self.disabled = set()
        self.marked = set()
        self.link_loss = set()
        self.length = set()
        self.plane = set()         # rows whose protocol error is a plane mismatch
        self.credit_viol = set()   # (column, row)
        self.desc_corr = set()
        self.desc_uncorr = set()
        self.data_corr = set()
        self.data_uncorr = set()
        self.discard = {}          # column -> reason
        self.packet_out = {}       # column -> (class, bytes, poisoned)
        self.filler_end = set()    # column whose poison flag comes without a packet
        self.residence = {}        # column -> time
        self.congested = set()     # columns whose first word read was marked
        self.drain_done = set()

    def causes(self):
        causes = 0
        if self.protocol:
            causes |= regs.INT_PROTOCOL
        if self.credit_viol:
            causes |= regs.INT_CREDIT_VIOL
        if self.desc_uncorr:
            causes |= regs.INT_DESC_UNCORR
        if self.data_uncorr:
            causes |= regs.INT_DATA_UNCORR
        if self.desc_corr or self.data_corr:
            causes |= regs.INT_CORRECTED
        if self.drain_done:
            causes |= regs.INT_DRAIN_DONE
        if D["DISC_TIMEOUT"] in self.discard.values():
            causes |= regs.INT_TIMEOUT
        if self.link_loss:
            causes |= regs.INT_LINK_LOSS
        return causes


class StatsModel:
    """Counters of the statistics space, kept from the events alone."""

    def __init__(self, ports):
        self.ports = ports
        self.classes = {name: [[0] * CLASSES for _ in range(ports)]
                        for name in ("in_pkts", "in_bytes", "out_pkts", "out_bytes")}
        self.events = [dict.fromkeys(EVENT_NAMES, 0) for _ in range(ports)]
        self.totals = dict.fromkeys(GLOBAL_NAMES.values(), 0)

    def apply(self, events):
        for row, (cls, size) in events.packet_in.items():
            self.classes["in_pkts"][row][cls] += 1
            self.classes["in_bytes"][row][cls] += size
        for column, (cls, size, poisoned) in events.packet_out.items():
            self.classes["out_pkts"][column][cls] += 1
            self.classes["out_bytes"][column][cls] += size
            self.events[column]["OUT_POISONED"] += poisoned
        for name, rows in (("IN_PROTO", events.protocol), ("IN_DISABLED", events.disabled),
                           ("IN_MARKED", events.marked), ("IN_LINK_LOSS", events.link_loss),
                           ("IN_LENGTH", events.length), ("IN_PLANE", events.plane),
                           ("ECC_DATA_CORR", events.data_corr),
                           ("ECC_DATA_UNCORR", events.data_uncorr)):
            for port in rows:
                self.events[port][name] += 1
        for column, row in events.credit_viol:
            self.events[row]["IN_CREDIT_VIOL"] += 1
        for column, _row in events.desc_corr:
            self.events[column]["ECC_DESC_CORR"] += 1
        for column, _row in events.desc_uncorr:
            self.events[column]["ECC_DESC_UNCORR"] += 1
        for column, reason in events.discard.items():
            if reason in DISCARD_NAMES:
                self.events[column][DISCARD_NAMES[reason]] += 1
        for column in events.congested:
            self.events[column]["OUT_CONGESTED"] += 1
        for column, time in events.residence.items():
            self.events[column]["MAX_RES"] = max(self.events[column]["MAX_RES"], time)
        self.totals["ECC_CORR"] += len(events.desc_corr) + len(events.data_corr)
        self.totals["ECC_UNCORR"] += len(events.desc_uncorr) + len(events.data_uncorr)
        self.totals["CREDIT_VIOL"] += len(events.credit_viol)
        self.totals["PROTO_ERRORS"] += len(events.protocol)

    def clear_max_res(self, port):
        self.events[port]["MAX_RES"] = 0

    def decode(self, address):
        """Return (kind, port, key) of a mapped counter address, or None."""
        if address in GLOBAL_NAMES:
            return ("total", None, GLOBAL_NAMES[address])
        if address & 3 or not STAT_BASE <= address < STAT_BASE + self.ports * STAT_STRIDE:
            return None
        port, offset = divmod(address - STAT_BASE, STAT_STRIDE)
        if offset < CLASSES * CLASS_STRIDE:
            cls, field = divmod(offset, CLASS_STRIDE)
            if field not in CLASS_FIELDS:
                return None
            name, half = CLASS_FIELDS[field]
            return ("class", port, (name, cls, half))
        for name, event_offset in EVENT_OFFSET.items():
            if offset == event_offset:
                return ("event", port, name)
        return None

    def full_value(self, decoded):
        """Whole counter value, 48 bits for byte counters."""
        kind, port, key = decoded
        if kind == "total":
            return self.totals[key] & STAT_MASK
        if kind == "event":
            value = self.events[port][key]
            return value & (STAMP_MASK if key == "MAX_RES" else STAT_MASK)
        name, cls, _half = key
        value = self.classes[name][port][cls]
        return value & (BYTES_MASK if name.endswith("bytes") else STAT_MASK)

    def all_counters(self):
        """Every mapped counter address with its decoded key, byte counters by low word."""
        addresses = list(GLOBAL_NAMES)
        for port in range(self.ports):
            base = STAT_BASE + port * STAT_STRIDE
            for cls in range(CLASSES):
                for field, (_name, half) in CLASS_FIELDS.items():
                    if half != "high":
                        addresses.append(base + cls * CLASS_STRIDE + field)
            for name, offset in EVENT_OFFSET.items():
                if name != "MAX_RES":
                    addresses.append(base + offset)
        return addresses
