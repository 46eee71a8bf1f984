# =============================================================================
# registers.py : register file, shadows and configuration banks
# =============================================================================
import numpy as np

from .network import WEIGHTS, signed

ID = 0x504A5450
VERSION = 0x00010001
SECTORS = 18
RINGS = 14

ADDR_ID = 0x000
ADDR_VERSION = 0x004
ADDR_BUILD = 0x008
ADDR_CONTROL = 0x010
ADDR_ALIGN_DELAY = 0x014
ADDR_STATUS = 0x018
ADDR_LINK_MASK = 0x020
ADDR_SEED_THRESHOLD = 0x024
ADDR_VETO_FRACTION = 0x028
ADDR_TAG_SHIFT = 0x02C
ADDR_CRC_STICKY = 0x030
ADDR_ALIGN_STICKY = 0x034
ADDR_INCOMPLETE_STICKY = 0x038
ADDR_CROSSING_COUNT = 0x040
ADDR_EMPTY_COUNT = 0x044
ADDR_ORBIT_ERROR_COUNT = 0x048
ADDR_MAC_OP_COUNT = 0x04C
ADDR_CRC_COUNT = 0x100
ADDR_ALIGN_COUNT = 0x180
ADDR_INCOMPLETE_COUNT = 0x200
ADDR_TAG_BIAS = 0x300
ADDR_TAG_WEIGHT = 0x400

BIASES = 9
WEIGHT_WORDS = (WEIGHTS + 3) // 4
SEED_THRESHOLD_RESET = 16
VETO_FRACTION_RESET = 64
LINK_MASK_BITS = (1 << SECTORS) - 1
TAG_SHIFT_BITS = 0x001F1F1F


def strobe_mask(strobe):
    mask = 0
    for lane in range(4):
        if (strobe >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class Bank:
    """Configuration of one epoch, loaded at an apply."""

    __slots__ = ("link_mask", "seed_threshold", "veto_fraction", "shifts", "biases", "weights")

    def __init__(self, link_mask, seed_threshold, veto_fraction, shifts, biases, weights):
        self.link_mask = link_mask
        self.seed_threshold = seed_threshold
        self.veto_fraction = veto_fraction
        self.shifts = shifts
        self.biases = biases
        self.weights = weights


class Registers:
    """Software-visible registers that hold written values."""

    def __init__(self, tag_build):
        self.tag_build = bool(tag_build)
        self.reset()

    def reset(self):
        self.apply_hold = 0
        self.align_delay = 0
        self.link_mask = 0
        self.seed_threshold = SEED_THRESHOLD_RESET
        self.veto_fraction = VETO_FRACTION_RESET
        self.tag_shift = 0
        self.biases = [0] * BIASES
        self.weight_words = [0] * WEIGHT_WORDS

    def bank(self):
        shifts = (self.tag_shift & 0x1F, (self.tag_shift >> 8) & 0x1F, (self.tag_shift >> 16) & 0x1F)
        weight_bytes = []
        for word in self.weight_words:
            weight_bytes.extend((word >> (8 * lane)) & 0xFF for lane in range(4))
        weights = signed(np.array(weight_bytes[:WEIGHTS]), 8)
        biases = signed(np.array(self.biases), 16)
        return Bank(self.link_mask, self.seed_threshold, self.veto_fraction, shifts, biases, weights)

    def is_tag(self, addr):
        return (
            addr == ADDR_TAG_SHIFT
            or addr == ADDR_MAC_OP_COUNT
            or ADDR_TAG_BIAS <= addr < ADDR_TAG_BIAS + 4 * BIASES
            or ADDR_TAG_WEIGHT <= addr < ADDR_TAG_WEIGHT + 4 * WEIGHT_WORDS
        )

    def write(self, addr, data, strobe):
        """Apply a completed write. Returns the CONTROL pulses (resync, clear)."""
        addr &= 0xFFC
        mask = strobe_mask(strobe)

        def merged(old, bits):
            return ((old & ~mask) | (data & mask)) & bits

        if self.is_tag(addr) and not self.tag_build:
            return False, False
        if addr == ADDR_CONTROL:
            pulse = data & mask
            self.apply_hold = (merged(self.apply_hold << 2, 0x4)) >> 2
            return bool(pulse & 1), bool(pulse & 2)
        if addr == ADDR_ALIGN_DELAY:
            self.align_delay = merged(self.align_delay, 0x3F)
        elif addr == ADDR_LINK_MASK:
            self.link_mask = merged(self.link_mask, LINK_MASK_BITS)
        elif addr == ADDR_SEED_THRESHOLD:
            self.seed_threshold = merged(self.seed_threshold, 0x1FF)
        elif addr == ADDR_VETO_FRACTION:
            self.veto_fraction = merged(self.veto_fraction, 0xFF)
        elif addr == ADDR_TAG_SHIFT:
            self.tag_shift = merged(self.tag_shift, TAG_SHIFT_BITS)
        elif ADDR_TAG_BIAS <= addr < ADDR_TAG_BIAS + 4 * BIASES:
            index = (addr - ADDR_TAG_BIAS) // 4
            self.biases[index] = merged(self.biases[index], 0xFFFF)
        elif ADDR_TAG_WEIGHT <= addr < ADDR_TAG_WEIGHT + 4 * WEIGHT_WORDS:
            index = (addr - ADDR_TAG_WEIGHT) // 4
            self.weight_words[index] = merged(self.weight_words[index], 0xFFFFFFFF)
        return False, False

    def stored(self):
        """Values of the written registers as a read returns them."""
        tag = self.tag_build
        values = {
            ADDR_ID: ID,
            ADDR_VERSION: VERSION,
            ADDR_BUILD: int(tag) | (RINGS << 8) | (SECTORS << 16),
            ADDR_CONTROL: self.apply_hold << 2,
            ADDR_ALIGN_DELAY: self.align_delay,
            ADDR_LINK_MASK: self.link_mask,
            ADDR_SEED_THRESHOLD: self.seed_threshold,
            ADDR_VETO_FRACTION: self.veto_fraction,
            ADDR_TAG_SHIFT: self.tag_shift if tag else 0,
        }
        for index in range(BIASES):
            values[ADDR_TAG_BIAS + 4 * index] = self.biases[index] if tag else 0
        for index in range(WEIGHT_WORDS):
            values[ADDR_TAG_WEIGHT + 4 * index] = self.weight_words[index] if tag else 0
        return values
