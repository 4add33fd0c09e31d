"""Bitwise CRC-16 of the fabric header and the credit word."""

from mcq_defs import D

POLY = D["CRC_POLY"]
INIT = D["CRC_INIT"]
WIDTH = D["CRC_W"]
TOP = 1 << (WIDTH - 1)
MASK = (1 << WIDTH) - 1


def crc16(value, bits):
    """CRC of the low `bits` bits of value, fed from the top bit down."""
    crc = INIT
    for index in range(bits - 1, -1, -1):
        feedback = ((crc >> (WIDTH - 1)) & 1) ^ ((value >> index) & 1)
        crc = (crc << 1) & MASK
        if feedback:
            crc ^= POLY
    return crc


def crc16_bytes(data):
    """CRC over a byte string, most significant byte first."""
    return crc16(int.from_bytes(data, "big"), 8 * len(data)) if data else INIT
