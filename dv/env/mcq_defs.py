"""Shared definitions read from rtl/include/mcq_defs.vh."""

import os
import re

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFS_PATH = os.path.join(ROOT, "rtl", "include", "mcq_defs.vh")

_DEFINE = re.compile(r"^\s*`define\s+MCQ_(\w+)\s+(\S+)")


def _number(text):
    # Convert a Verilog literal such as 16'h1021 or 2'd0
    text = text.replace("_", "")
    if "'" in text:
        _, rest = text.split("'", 1)
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[rest[0].lower()]
        return int(rest[1:], base)
    return int(text)


def load(path=DEFS_PATH):
    values = {}
    with open(path) as handle:
        for line in handle:
            match = _DEFINE.match(line)
            if match:
                values[match.group(1)] = _number(match.group(2))
    return values


D = load()

WORD_W = D["WORD_W"]
WORD_BYTES = D["WORD_BYTES"]
MIN_BYTES = D["MIN_BYTES"]
MAX_BYTES = D["MAX_BYTES"]
MAX_WORDS = D["MAX_WORDS"]
XP_DEPTH = D["XP_DEPTH"]
CLASSES = D["CLASSES"]
COUNT_W = D["COUNT_W"]
COUNT_MOD = 1 << COUNT_W
CREDIT_W = D["CREDIT_W"]
CREDIT_COUNTS = D["CREDIT_COUNTS"]
MODE_ONE = D["MODE_ONE"]
MODE_TWO = D["MODE_TWO"]
MODE_FOUR = D["MODE_FOUR"]
WORD_MASK = (1 << WORD_W) - 1
