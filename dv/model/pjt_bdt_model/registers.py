# =============================================================================
# registers.py : register map, shadows and configuration banks
# =============================================================================
from dataclasses import dataclass, field, replace

from .trees import ROWS, TREE_WORDS, LEAF_WORD, NODES

BLOCK_ID = 0x504A4254
BLOCK_VERSION = 0x00010002

ADDR_ID = 0x0000
ADDR_VERSION = 0x0004
ADDR_SIZE = 0x0008
ADDR_CONTROL = 0x0010
ADDR_ALIGN_DELAY = 0x0014
ADDR_STATUS = 0x0018
ADDR_TREE_COUNT = 0x001C
ADDR_INPUT_MASK = 0x0020
ADDR_HT_THRESHOLD = 0x0024
ADDR_MASS_SHIFT = 0x0028
ADDR_ENABLE = 0x002C
ADDR_BIAS = 0x0030
ADDR_THRESHOLD = 0x0040
ADDR_ETA_OFFSET = 0x0060
ADDR_FRAMING_STICKY = 0x0080
ADDR_ALIGN_STICKY = 0x0084
ADDR_UPSTREAM_STICKY = 0x0088
ADDR_CROSSING_COUNT = 0x00A0
ADDR_EMPTY_COUNT = 0x00A4
ADDR_ORBIT_ERROR_COUNT = 0x00A8
ADDR_DECISION_COUNT = 0x00B0
ADDR_FRAMING_COUNT = 0x0100
ADDR_ALIGN_COUNT = 0x0120
ADDR_UPSTREAM_COUNT = 0x0140
ADDR_TREE = 0x4000
ADDR_TREE_END = 0x8000

TREE_BYTES = 0x80
ENGINE_BYTES = 0x800

CONTROL_RESYNC = 1 << 0
CONTROL_COUNTER_CLEAR = 1 << 1
CONTROL_APPLY_HOLD = 1 << 2

STATUS_LOCKED = 1 << 0
STATUS_DRAINING = 1 << 1
STATUS_MARKER_PENDING = 1 << 2
STATUS_TABLE_IDLE = 1 << 3
STATUS_ENABLE = 1 << 4
STATUS_EPOCH = 1 << 5

ALIGN_DELAY_MASK = 0xFF
TREE_COUNT_MASK = 0x7F
HT_THRESHOLD_MASK = 0x1FFF
MASS_SHIFT_MASK = 0x1F
BIAS_MASK = 0x3FFFFF
THRESHOLD_MASK = 0xFFFFFF
ETA_OFFSET_MASK = 0x7F
ETA_OFFSET_MAX = 114
DECISIONS = 4

# Counter kinds, their per-input flag and their saturation limits
COUNT_LIMIT = {
    "crossing": 0xFFFFFFFF,
    "empty": 0xFFFFFFFF,
    "orbit": 0xFFFF,
    "decision": 0xFFFFFFFF,
    "framing": 0xFFFF,
    "align": 0xFFFF,
    "upstream": 0xFFFF,
}
STICKY_ADDR = {"framing": ADDR_FRAMING_STICKY, "align": ADDR_ALIGN_STICKY, "upstream": ADDR_UPSTREAM_STICKY}
INPUT_COUNT_ADDR = {"framing": ADDR_FRAMING_COUNT, "align": ADDR_ALIGN_COUNT, "upstream": ADDR_UPSTREAM_COUNT}


def strobe_mask(strobe):
    mask = 0
    for lane in range(4):
        if (strobe >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def merge(old, data, strobe, bits):
    mask = strobe_mask(strobe)
    return ((old & ~mask) | (data & mask)) & bits


# -----------------------------------------------------------------------------
# Configuration bank
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Bank:
    """Shadowed configuration of one epoch, loaded at an apply."""

    input_mask: int = 0
    eta_offset: tuple = ()
    ht_threshold: int = 0
    mass_shift: int = 0
    enable: int = 0
    bias: int = 0
    threshold: tuple = (0, 0, 0, 0)

    def signed_bias(self):
        return self.bias - (1 << 22) if self.bias >> 21 else self.bias


def reset_bank(inputs):
    return Bank(eta_offset=(0,) * inputs)


# -----------------------------------------------------------------------------
# Address decode
# -----------------------------------------------------------------------------
@dataclass
class Decode:
    """What an address names: kind is None outside the map."""

    kind: str = None
    index: int = 0
    tree: int = 0
    word: int = 0
    writable: bool = False


def decode(addr, inputs, engines):
    addr &= 0xFFFC
    fixed = {
        ADDR_ID: ("id", False),
        ADDR_VERSION: ("version", False),
        ADDR_SIZE: ("size", False),
        ADDR_CONTROL: ("control", True),
        ADDR_ALIGN_DELAY: ("align_delay", True),
        ADDR_STATUS: ("status", False),
        ADDR_TREE_COUNT: ("tree_count", True),
        ADDR_INPUT_MASK: ("input_mask", True),
        ADDR_HT_THRESHOLD: ("ht_threshold", True),
        ADDR_MASS_SHIFT: ("mass_shift", True),
        ADDR_ENABLE: ("enable", True),
        ADDR_BIAS: ("bias", True),
        ADDR_FRAMING_STICKY: ("sticky", True),
        ADDR_ALIGN_STICKY: ("sticky", True),
        ADDR_UPSTREAM_STICKY: ("sticky", True),
        ADDR_CROSSING_COUNT: ("counter", False),
        ADDR_EMPTY_COUNT: ("counter", False),
        ADDR_ORBIT_ERROR_COUNT: ("counter", False),
    }
    if addr in fixed:
        kind, writable = fixed[addr]
        return Decode(kind, writable=writable)
    if ADDR_THRESHOLD <= addr < ADDR_THRESHOLD + 4 * DECISIONS:
        return Decode("threshold", (addr - ADDR_THRESHOLD) // 4, writable=True)
    if ADDR_ETA_OFFSET <= addr < ADDR_ETA_OFFSET + 4 * inputs:
        return Decode("eta_offset", (addr - ADDR_ETA_OFFSET) // 4, writable=True)
    if ADDR_DECISION_COUNT <= addr < ADDR_DECISION_COUNT + 4 * DECISIONS:
        return Decode("counter")
    for base in INPUT_COUNT_ADDR.values():
        if base <= addr < base + 4 * inputs:
            return Decode("counter")
    if ADDR_TREE <= addr < ADDR_TREE_END:
        offset = addr - ADDR_TREE
        engine = offset // ENGINE_BYTES
        row = (offset % ENGINE_BYTES) // TREE_BYTES
        word = (offset % TREE_BYTES) // 4
        if engine < engines and row < ROWS and (word < NODES or word >= LEAF_WORD) and word < TREE_WORDS:
            return Decode("tree", tree=ROWS * engine + row, word=word, writable=True)
    return Decode()


def counter_key(addr, inputs):
    """Event kind and input (or decision bit) a counter address counts."""
    addr &= 0xFFFC
    if addr == ADDR_CROSSING_COUNT:
        return ("crossing", None)
    if addr == ADDR_EMPTY_COUNT:
        return ("empty", None)
    if addr == ADDR_ORBIT_ERROR_COUNT:
        return ("orbit", None)
    if ADDR_DECISION_COUNT <= addr < ADDR_DECISION_COUNT + 4 * DECISIONS:
        return ("decision", (addr - ADDR_DECISION_COUNT) // 4)
    for kind, base in INPUT_COUNT_ADDR.items():
        if base <= addr < base + 4 * inputs:
            return (kind, (addr - base) // 4)
    raise ValueError(f"{addr:#06x} is not a counter")


def sticky_kind(addr):
    addr &= 0xFFFC
    for kind, sticky_addr in STICKY_ADDR.items():
        if addr == sticky_addr:
            return kind
    raise ValueError(f"{addr:#06x} is not a sticky register")


# -----------------------------------------------------------------------------
# Written registers
# -----------------------------------------------------------------------------
@dataclass
class Registers:
    """Values held by the RW, RW-S and RW-T registers, as a read returns them."""

    inputs: int
    engines: int
    apply_hold: int = 0
    align_delay: int = 0
    tree_count: int = 0
    shadow: Bank = None
    mask_bits: int = field(init=False, default=0)

    def __post_init__(self):
        self.mask_bits = (1 << self.inputs) - 1
        if self.shadow is None:
            self.shadow = reset_bank(self.inputs)

    def reset(self):
        self.apply_hold = 0
        self.align_delay = 0
        self.tree_count = 0
        self.shadow = reset_bank(self.inputs)

    def read(self, target):
        kind = target.kind
        shadow = self.shadow
        if kind == "id":
            return BLOCK_ID
        if kind == "version":
            return BLOCK_VERSION
        if kind == "size":
            return self.inputs | self.engines << 8 | (ROWS * self.engines) << 16
        if kind == "control":
            return self.apply_hold << 2
        if kind == "align_delay":
            return self.align_delay
        if kind == "tree_count":
            return self.tree_count
        if kind == "input_mask":
            return shadow.input_mask
        if kind == "ht_threshold":
            return shadow.ht_threshold
        if kind == "mass_shift":
            return shadow.mass_shift
        if kind == "enable":
            return shadow.enable
        if kind == "bias":
            return shadow.bias
        if kind == "threshold":
            return shadow.threshold[target.index]
        if kind == "eta_offset":
            return shadow.eta_offset[target.index]
        raise ValueError(kind)

    def refused(self, target, data, strobe):
        """A write of a mapped RW register that is refused for its value."""
        if target.kind == "tree_count":
            return merge(self.tree_count, data, strobe, TREE_COUNT_MASK) > ROWS * self.engines
        if target.kind == "eta_offset":
            old = self.shadow.eta_offset[target.index]
            return merge(old, data, strobe, ETA_OFFSET_MASK) > ETA_OFFSET_MAX
        return False

    def write(self, target, data, strobe):
        """Store a completed write of a plain or shadowed register."""
        kind = target.kind
        shadow = self.shadow
        if kind == "control":
            self.apply_hold = merge(self.apply_hold << 2, data, strobe, CONTROL_APPLY_HOLD) >> 2
        elif kind == "align_delay":
            self.align_delay = merge(self.align_delay, data, strobe, ALIGN_DELAY_MASK)
        elif kind == "tree_count":
            self.tree_count = merge(self.tree_count, data, strobe, TREE_COUNT_MASK)
        elif kind == "input_mask":
            self.shadow = replace(shadow, input_mask=merge(shadow.input_mask, data, strobe, self.mask_bits))
        elif kind == "ht_threshold":
            self.shadow = replace(shadow, ht_threshold=merge(shadow.ht_threshold, data, strobe, HT_THRESHOLD_MASK))
        elif kind == "mass_shift":
            self.shadow = replace(shadow, mass_shift=merge(shadow.mass_shift, data, strobe, MASS_SHIFT_MASK))
        elif kind == "enable":
            self.shadow = replace(shadow, enable=merge(shadow.enable, data, strobe, 1))
        elif kind == "bias":
            self.shadow = replace(shadow, bias=merge(shadow.bias, data, strobe, BIAS_MASK))
        elif kind == "threshold":
            values = list(shadow.threshold)
            values[target.index] = merge(values[target.index], data, strobe, THRESHOLD_MASK)
            self.shadow = replace(shadow, threshold=tuple(values))
        elif kind == "eta_offset":
            values = list(shadow.eta_offset)
            values[target.index] = merge(values[target.index], data, strobe, ETA_OFFSET_MASK)
            self.shadow = replace(shadow, eta_offset=tuple(values))
        else:
            raise ValueError(kind)
