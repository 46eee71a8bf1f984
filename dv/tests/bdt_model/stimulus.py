# =============================================================================
# stimulus.py : pin records for the classifier model tests
# =============================================================================
import numpy as np

from pjt_bdt_model import ApbAccess, Record, pack_jet

CROSSING = 14
RESET_LOW = (1, 3)
FIRST_ACTIVE = 6
ACCESS_SPACING = 4

ADDR = {
    "ID": 0x0000, "VERSION": 0x0004, "SIZE": 0x0008, "CONTROL": 0x0010, "ALIGN_DELAY": 0x0014,
    "STATUS": 0x0018, "TREE_COUNT": 0x001C, "INPUT_MASK": 0x0020, "HT_THRESHOLD": 0x0024,
    "MASS_SHIFT": 0x0028, "ENABLE": 0x002C, "BIAS": 0x0030, "THRESHOLD": 0x0040,
    "ETA_OFFSET": 0x0060, "FRAMING_STICKY": 0x0080, "ALIGN_STICKY": 0x0084,
    "UPSTREAM_STICKY": 0x0088, "CROSSING_COUNT": 0x00A0, "EMPTY_COUNT": 0x00A4,
    "ORBIT_ERROR_COUNT": 0x00A8, "DECISION_COUNT": 0x00B0, "FRAMING_COUNT": 0x0100,
    "ALIGN_COUNT": 0x0120, "UPSTREAM_COUNT": 0x0140, "TREE": 0x4000,
}


def header(bc, jet_count, empty=False):
    return (bc & 0xFFF) | int(empty) << 12 | (jet_count & 7) << 52


def tree_addr(tree, word):
    return ADDR["TREE"] + 0x800 * (tree // 14) + 0x80 * (tree % 14) + 4 * word


class Stimulus:
    """Pins cycle by cycle; the record starts with rst_n high, then a reset."""

    def __init__(self, inputs, cycles):
        self.inputs = inputs
        self.cycles = cycles
        self.in_valid = np.zeros((cycles, inputs), dtype=np.uint8)
        self.in_data = np.zeros((cycles, inputs), dtype=np.uint64)
        self.marker = np.zeros(cycles, dtype=np.uint8)
        self.rst_n = np.ones(cycles, dtype=np.uint8)
        self.rst_n[RESET_LOW[0]:RESET_LOW[1] + 1] = 0
        self.apb = []
        self.next_access = FIRST_ACTIVE

    def reset(self, first, last):
        self.rst_n[first:last + 1] = 0

    def beats(self, p, cycle, words):
        for offset, word in enumerate(words[:max(0, self.cycles - cycle)]):
            self.in_valid[cycle + offset, p] = 1
            self.in_data[cycle + offset, p] = np.uint64(word)

    def frame(self, p, cycle, bc, jets=(), empty=False, jet_count=None, length=7, valid_bits=None):
        """A header and jet beats from cycle on; jets are (eta, phi, et, veto, score)."""
        words = [pack_jet(*jet) for jet in jets] + [0] * (6 - len(jets))
        if valid_bits is not None:
            words = [(w & ~1) | bit for w, bit in zip(words, valid_bits)]
        count = len(jets) if jet_count is None else jet_count
        all_words = [header(bc, count, empty)] + words
        all_words += [0] * max(0, length - len(all_words))
        self.beats(p, cycle, all_words[:length])

    def marker_at(self, cycle):
        self.marker[cycle] = 1

    def access(self, write, addr, data=0, strb=0xF, cycle=None):
        if cycle is None:
            cycle = self.next_access
        access = ApbAccess(cycle, write, addr, data, strb)
        self.apb.append(access)
        self.next_access = max(self.next_access, cycle) + ACCESS_SPACING
        return len(self.apb) - 1

    def write(self, addr, data, strb=0xF, cycle=None):
        return self.access(True, addr, data, strb, cycle)

    def read(self, addr, cycle=None):
        return self.access(False, addr, cycle=cycle)

    def write_tree(self, tree, feature, threshold, leaf):
        for word in range(15):
            self.write(tree_addr(tree, word), (int(feature[word]) & 0x1F) << 16 | (int(threshold[word]) & 0xFFFF))
        for leaf_index in range(16):
            self.write(tree_addr(tree, 16 + leaf_index), int(leaf[leaf_index]) & 0xFFFF)

    def record(self):
        return Record(self.inputs, self.in_valid, self.in_data, self.marker, self.rst_n, list(self.apb))


def stream(stim, s0, crossings, jets_of, skew=(0,), bc_of=None):
    """Frames of crossings 0 .. crossings - 1, header of input p at s(b) - 2 - skew[p]."""
    for b in range(crossings):
        start = s0 + CROSSING * b
        bc = b % 4096 if bc_of is None else bc_of(b)
        for p in range(stim.inputs):
            lead = skew[p] if p < len(skew) else skew[-1]
            stim.frame(p, start - 2 - lead, bc, jets_of(b, p))
