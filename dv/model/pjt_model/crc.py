# =============================================================================
# crc.py : link CRC-16 and link frame encoder
# =============================================================================
import numpy as np

POLY = 0x1021
INIT = 0xFFFF
RING_WORDS = 14


def CRC(data, crc=INIT):
    for byte in bytes(data):
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ POLY) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
    return crc


# Sixteen bits at a time
def _half_table():
    value = np.arange(1 << 16, dtype=np.uint32)
    for _ in range(16):
        top = (value & 0x8000) != 0
        value = ((value << 1) & 0xFFFF) ^ np.where(top, POLY, 0).astype(np.uint32)
    return value.tolist()


HALF_TABLE = _half_table()


def crc_words(words):
    """CRC of a frame over words 0 to 12 and the low half of word 13."""
    table = HALF_TABLE
    crc = INIT
    for index, word in enumerate(words):
        if index < RING_WORDS - 1:
            crc = table[crc ^ ((word >> 16) & 0xFFFF)]
        crc = table[crc ^ (word & 0xFFFF)]
    return crc


def encode_frame(bc, regions_ecal, regions_hcal, corrupt_crc=False):
    ecal = [int(v) & 0xFF for v in regions_ecal]
    hcal = [int(v) & 0xFF for v in regions_hcal]
    words = [(hcal[k] << 8) | ecal[k] for k in range(RING_WORDS)]
    words[0] |= (int(bc) & 0xFFF) << 16
    crc = crc_words(words)
    if corrupt_crc:
        crc ^= 0x0001
    words[RING_WORDS - 1] |= crc << 16
    return words
