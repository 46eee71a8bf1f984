# =============================================================================
# registers.py : register map, write rules, shadows and banks
# =============================================================================
from dataclasses import dataclass

from .config import WEIGHTS, Bank

BLOCK_ID = 0x504A5046
BLOCK_VERSION = 0x00010001
ADDR_MASK = 0xFFC

RO = "RO"
RW = "RW"
RWS = "RW-S"
W1C = "W1C"
CONTROL = "W1P/RW"

CONTROL_RESYNC = 1 << 0
CONTROL_COUNTER_CLEAR = 1 << 1
CONTROL_APPLY_HOLD = 1 << 2

STATUS_LOCKED = 1 << 0
STATUS_DRAINING = 1 << 1
STATUS_MARKER_PENDING = 1 << 2
STATUS_EPOCH = 1 << 3


@dataclass(frozen=True)
class Register:
    """One mapped word: field is the Bank attribute of an RW-S register."""

    addr: int
    name: str
    access: str
    reset: int
    mask: int
    field: str = None
    index: int = None
    low: int = None
    high: int = None


def width(bits):
    return (1 << bits) - 1


def input_bits(num_calo, num_track):
    return width(num_calo) | width(num_track) << 8


# Shadowed registers as (offset, name, bank field, width, reset, lowest, highest)
SHADOWED = [
    (0x028, "QUALITY_MIN", "quality_min", 3, 0, None, None),
    (0x02C, "PT_MIN", "pt_min", 13, 0, None, None),
    (0x030, "VERTEX_PT_CAP", "vertex_pt_cap", 13, 0x1FFF, None, None),
    (0x034, "VERTEX_MIN", "vertex_min", 22, 1, 1, None),
    (0x038, "DZ_MAX", "dz_max", 10, 32, None, None),
    (0x03C, "DR2_LINK", "dr2_link", 10, 64, None, 255),
    (0x040, "CALO_SCALE", "calo_scale", 8, 128, None, None),
    (0x044, "NEUTRAL_MIN", "neutral_min", 14, 1, 1, None),
    (0x048, "DR2_PUPPI", "dr2_puppi", 10, 255, None, 255),
    (0x04C, "DR2_MIN", "dr2_min", 10, 1, 1, 255),
    (0x050, "PUPPI_PT_CAP", "puppi_pt_cap", 8, 255, None, None),
    (0x054, "ALPHA_OFFSET", "alpha_offset", 9, 0, None, None),
    (0x058, "PUPPI_MIN", "puppi_min", 14, 1, None, None),
]
ETA_OFFSET_MAX = 114
WEIGHT_MAX = 256


def register_map(num_calo, num_track):
    """Every mapped register for P calorimeter inputs and T track links (8.2)."""
    calo = width(num_calo)
    both = input_bits(num_calo, num_track)
    track = width(num_track) << 8
    rows = [
        Register(0x000, "ID", RO, BLOCK_ID, 0xFFFFFFFF),
        Register(0x004, "VERSION", RO, BLOCK_VERSION, 0xFFFFFFFF),
        Register(0x008, "SIZE", RO, num_calo | num_track << 8, 0xF0F),
        Register(0x010, "CONTROL", CONTROL, 0, CONTROL_APPLY_HOLD),
        Register(0x014, "ALIGN_DELAY", RW, 0, 0xFF),
        Register(0x018, "STATUS", RO, 0, 0xF),
        Register(0x020, "CALO_MASK", RWS, 0, calo, "calo_mask"),
        Register(0x024, "TRACK_MASK", RWS, 0, width(num_track), "track_mask"),
    ]
    for offset, name, bank_field, bits, reset, low, high in SHADOWED:
        rows.append(Register(offset, name, RWS, reset, width(bits), bank_field, None, low, high))
    for p in range(num_calo):
        rows.append(Register(0x060 + 4 * p, f"ETA_OFFSET[{p}]", RWS, 0, 0x7F, "eta_offset", p, None, ETA_OFFSET_MAX))
    rows += [
        Register(0x080, "FRAMING_STICKY", W1C, 0, both),
        Register(0x084, "CRC_STICKY", W1C, 0, track),
        Register(0x088, "ALIGN_STICKY", W1C, 0, both),
        Register(0x08C, "UPSTREAM_STICKY", W1C, 0, calo),
        Register(0x0A0, "CROSSING_COUNT", RO, 0, 0xFFFFFFFF),
        Register(0x0A4, "EMPTY_COUNT", RO, 0, 0xFFFFFFFF),
        Register(0x0A8, "ORBIT_ERROR_COUNT", RO, 0, 0xFFFF),
        Register(0x0AC, "NO_VERTEX_COUNT", RO, 0, 0xFFFFFFFF),
        Register(0x0B0, "OVERFLOW_COUNT", RO, 0, 0xFFFFFFFF),
        Register(0x0B4, "PILEUP_COUNT", RO, 0, 0xFFFFFFFF),
    ]
    for base, name, count in (
        (0x100, "CALO_FRAMING_COUNT", num_calo),
        (0x110, "CALO_ALIGN_COUNT", num_calo),
        (0x120, "CALO_UPSTREAM_COUNT", num_calo),
        (0x140, "TRACK_FRAMING_COUNT", num_track),
        (0x150, "TRACK_CRC_COUNT", num_track),
        (0x160, "TRACK_ALIGN_COUNT", num_track),
    ):
        for index in range(count):
            rows.append(Register(base + 4 * index, f"{name}[{index}]", RO, 0, 0xFFFF, None, index))
    for i in range(WEIGHTS):
        rows.append(Register(0x400 + 4 * i, f"WEIGHT[{i}]", RWS, 256, 0x1FF, "weight", i, None, WEIGHT_MAX))
    return {row.addr: row for row in rows}


def lookup(addr, num_calo, num_track):
    """Register at a byte address, bits [1:0] ignored, or None outside the map (8.1)."""
    return register_map(num_calo, num_track).get(addr & ADDR_MASK)


def by_name(name, num_calo=4, num_track=4):
    for row in register_map(num_calo, num_track).values():
        if row.name == name:
            return row
    raise KeyError(name)


def read_mask(addr, num_calo, num_track):
    """Bits a read can return, zero outside the map (8.2)."""
    row = lookup(addr, num_calo, num_track)
    return 0 if row is None else row.mask


# -----------------------------------------------------------------------------
# Write rules
# -----------------------------------------------------------------------------
def strobe_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


def merge(current, value, strobe):
    """Register word after the byte lanes of a write (8.1)."""
    mask = strobe_mask(strobe)
    return (current & ~mask) | (value & mask)


def refused(row, field_value):
    """Range check on the field as it stands after the strobes (8.1, 8.2)."""
    if row.low is not None and field_value < row.low:
        return True
    return row.high is not None and field_value > row.high


def write_outcome(addr, value, strobe, num_calo, num_track, current):
    """(pslverr, value the register reads afterwards) of a completed write.

    current is the value the register reads before the write. An unmapped
    address, a read-only register and a refused value leave it unchanged.
    """
    row = lookup(addr, num_calo, num_track)
    if row is None:
        return True, current
    if row.access == RO:
        return True, current
    if row.access == W1C:
        return False, current & ~(value & strobe_mask(strobe)) & row.mask
    merged = merge(current, value, strobe)
    if row.access == CONTROL:
        return False, merged & CONTROL_APPLY_HOLD
    field_value = merged & row.mask
    if refused(row, field_value):
        return True, current
    return False, field_value


def control_pulses(value, strobe):
    """RESYNC and COUNTER_CLEAR bits of a CONTROL write (8.2)."""
    return value & strobe_mask(strobe) & (CONTROL_RESYNC | CONTROL_COUNTER_CLEAR)


# -----------------------------------------------------------------------------
# Shadows, banks and epoch
# -----------------------------------------------------------------------------
class RegisterModel:
    """Written registers, the shadows and two banks with the epoch (8.1 to 8.3).

    Calls are taken in completion order, so a shadow write completing in
    the cycle of an apply is given after apply().
    """

    def __init__(self, num_calo, num_track):
        self.num_calo = num_calo
        self.num_track = num_track
        self.map = register_map(num_calo, num_track)
        self.reset()

    def reset(self):
        self.values = {addr: row.reset for addr, row in self.map.items()}
        self.banks = [self.shadow_bank(), self.shadow_bank()]
        self.epoch = 0
        self.pulses = []

    @property
    def apply_hold(self):
        return bool(self.values[0x010] & CONTROL_APPLY_HOLD)

    def shadow_bank(self):
        bank = Bank()
        for row in self.map.values():
            if row.field is None:
                continue
            if row.index is None:
                setattr(bank, row.field, self.values[row.addr])
            else:
                getattr(bank, row.field)[row.index] = self.values[row.addr]
        return bank

    def read(self, addr):
        """(pslverr, data) of a read (8.1)."""
        row = self.map.get(addr & ADDR_MASK)
        if row is None:
            return True, 0
        return False, self.values[row.addr] & row.mask

    def write(self, addr, value, strobe=0xF):
        """pslverr of a write, stored when it is accepted (8.1, 8.2)."""
        row = self.map.get(addr & ADDR_MASK)
        current = self.values[row.addr] if row is not None else 0
        error, new_value = write_outcome(addr, value, strobe, self.num_calo, self.num_track, current)
        if not error:
            self.values[row.addr] = new_value
            if row.access == CONTROL and control_pulses(value, strobe):
                self.pulses.append(control_pulses(value, strobe))
        return error

    def set_value(self, addr, value):
        """Load a read-only counter, status or sticky word as the block holds it."""
        row = self.map[addr & ADDR_MASK]
        self.values[row.addr] = value & row.mask

    def apply(self):
        """Apply at the start of a crossing 0, skipped under APPLY_HOLD (8.3)."""
        if self.apply_hold:
            return False
        self.epoch ^= 1
        self.banks[self.epoch] = self.shadow_bank()
        return True

    def bank(self, epoch=None):
        return self.banks[self.epoch if epoch is None else epoch].copy()
