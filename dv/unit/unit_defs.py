# Shared definitions for the unit benches

import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
DEFS_FILE = os.path.join(HERE, "..", "..", "rtl", "include", "mcq_defs.vh")

_DEFINE = re.compile(r"^\s*`define\s+MCQ_(\w+)\s+(\S+)")
_SIZED = re.compile(r"^(\d+)?'([bdhBDH])([0-9a-fA-F_]+)$")


def _number(text):
    text = text.replace("_", "") if "'" not in text else text
    sized = _SIZED.match(text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2).lower()]
        return int(sized.group(3).replace("_", ""), base)
    return int(text, 0)


def load(path=DEFS_FILE):
    values = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = _DEFINE.match(line)
            if match:
                try:
                    values[match.group(1)] = _number(match.group(2))
                except ValueError:
                    pass
    return values


D = load()

# Take register names from the software header through the testbench's reader
sys.path.append(os.path.join(HERE, "..", "env"))
from mcq_regs import bit_index, regs

# SECDED positions of the 64 data bits (non-powers of two from 3 up)
LANE_DATA_W = D["LANE_W"]
_POSITIONS = [p for p in range(3, 72) if p & (p - 1)][:LANE_DATA_W]


def _masks(data_w):
    masks = []
    for bit in range(7):
        mask = 0
        for index in range(data_w):
            if (_POSITIONS[index] >> bit) & 1:
                mask |= 1 << index
        masks.append(mask)
    return masks


_LANE_MASKS = _masks(LANE_DATA_W)


def secded_check(data, data_w=LANE_DATA_W):
    masks = _LANE_MASKS if data_w == LANE_DATA_W else _masks(data_w)
    data &= (1 << data_w) - 1
    check = 0
    for bit, mask in enumerate(masks):
        check |= (bin(data & mask).count("1") & 1) << bit
    overall = bin(data).count("1") + bin(check).count("1")
    return check | ((overall & 1) << 7)


def encode_word(data):
    code = 0
    for lane in range(D["LANES"]):
        lane_data = (data >> (lane * D["LANE_W"])) & ((1 << D["LANE_W"]) - 1)
        lane_code = (secded_check(lane_data) << D["LANE_W"]) | lane_data
        code |= lane_code << (lane * D["LANE_CODE_W"])
    return code


def encode_descriptor(units, error, mark):
    data = (
        (units << D["DESC_UNITS_LSB"]) | (error << D["DESC_ERROR"]) | (mark << D["DESC_MARK"])
    )
    return (secded_check(data, D["DESC_DATA_W"]) << D["DESC_DATA_W"]) | data


def side_word(stamp, first, last, error, stamped=0):
    """Side bits of a stored word: stamp and stamped flag on the first word, error on the last."""
    side = 0
    if first:
        side |= (stamp & ((1 << D["SIDE_STAMP_W"]) - 1)) << D["SIDE_STAMP_LSB"]
        side |= (1 if stamped else 0) << D["SIDE_STAMPED"]
    if last and error:
        side |= 1 << D["SIDE_ERROR"]
    parity = bin(side).count("1") & 1
    return side | (parity << D["SIDE_PARITY"])


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    result = 0
    for index, value in enumerate(values):
        result |= (value & ((1 << width) - 1)) << (index * width)
    return result
