# =============================================================================
# stimulus.py : correlator frames, events and register plan
# =============================================================================
import numpy as np
from pjt_pf_model.frames import Jet, Track

# -----------------------------------------------------------------------------
# Frame and timing constants
# -----------------------------------------------------------------------------
CROSSING = 14
CALO_BEATS = 7
TRACK_BEATS = 14
OUT_BEATS = 14
JETS = 6
TRACKS = 12
CANDIDATES = 13
RINGS = 14
SECTORS = 18
PHI_FINE = 144
ET_MAX = 8191
PT_MAX = 8191
Z0_MIN = -512
Z0_MAX = 511
BC_MOD = 4096
ALIGN_DELAY_MAX = 255
ETA_OFFSET_MAX = 114
RESET_START = 0
RESET_CYCLES = 4
SYNC_CYCLES = 2
DRAIN_CYCLES = 80

# Header cycles relative to s(b), and the last beat of a frame at the late edge
TRACK_EARLIEST = -44
TRACK_LATEST = -3
CALO_EARLIEST = -44
CALO_LATEST = 4
LAST_BEAT = 10

# Beat types of a track link
TYPE_NONE = 0
TYPE_HEADER = 1
TYPE_TRACK = 2
TYPE_TRAILER = 3


def groups(num_calo):
    return -(-6 * num_calo // 4)


def latency(num_calo):
    """Last input beat to last output beat at the minimum alignment delay."""
    return 42 + groups(num_calo)


def header_offset(num_calo):
    """Output header cycle relative to s(b)."""
    return 39 + groups(num_calo)


# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID = 0x000
VERSION = 0x004
SIZE = 0x008
CONTROL = 0x010
ALIGN_DELAY = 0x014
STATUS = 0x018
CALO_MASK = 0x020
TRACK_MASK = 0x024
QUALITY_MIN = 0x028
PT_MIN = 0x02C
VERTEX_PT_CAP = 0x030
VERTEX_MIN = 0x034
DZ_MAX = 0x038
DR2_LINK = 0x03C
CALO_SCALE = 0x040
NEUTRAL_MIN = 0x044
DR2_PUPPI = 0x048
DR2_MIN = 0x04C
PUPPI_PT_CAP = 0x050
ALPHA_OFFSET = 0x054
PUPPI_MIN = 0x058
ETA_OFFSET = 0x060
FRAMING_STICKY = 0x080
CRC_STICKY = 0x084
ALIGN_STICKY = 0x088
UPSTREAM_STICKY = 0x08C
CROSSING_COUNT = 0x0A0
EMPTY_COUNT = 0x0A4
ORBIT_ERROR_COUNT = 0x0A8
NO_VERTEX_COUNT = 0x0AC
OVERFLOW_COUNT = 0x0B0
PILEUP_COUNT = 0x0B4
CALO_FRAMING_COUNT = 0x100
CALO_ALIGN_COUNT = 0x110
CALO_UPSTREAM_COUNT = 0x120
TRACK_FRAMING_COUNT = 0x140
TRACK_CRC_COUNT = 0x150
TRACK_ALIGN_COUNT = 0x160
WEIGHT = 0x400

BLOCK_ID = 0x504A5046
BLOCK_VERSION = 0x00010001

RESYNC = 0x1
COUNTER_CLEAR = 0x2
APPLY_HOLD = 0x4

STATUS_LOCKED = 0x1
STATUS_DRAINING = 0x2
STATUS_MARKER_PENDING = 0x4
STATUS_EPOCH = 0x8

TRACK_STICKY_SHIFT = 8
WEIGHTS = 64
WEIGHT_ONE = 256

# Shadowed scalar registers as (bank field, offset, bits, reset, lowest legal, highest legal)
SHADOW_FIELDS = (
    ("quality_min",   QUALITY_MIN,   3,  0,      0, 7),
    ("pt_min",        PT_MIN,        13, 0,      0, 8191),
    ("vertex_pt_cap", VERTEX_PT_CAP, 13, 0x1FFF, 0, 8191),
    ("vertex_min",    VERTEX_MIN,    22, 1,      1, (1 << 22) - 1),
    ("dz_max",        DZ_MAX,        10, 32,     0, 1023),
    ("dr2_link",      DR2_LINK,      10, 64,     0, 255),
    ("calo_scale",    CALO_SCALE,    8,  128,    0, 255),
    ("neutral_min",   NEUTRAL_MIN,   14, 1,      1, (1 << 14) - 1),
    ("dr2_puppi",     DR2_PUPPI,     10, 255,    0, 255),
    ("dr2_min",       DR2_MIN,       10, 1,      1, 255),
    ("puppi_pt_cap",  PUPPI_PT_CAP,  8,  255,    0, 255),
    ("alpha_offset",  ALPHA_OFFSET,  9,  0,      0, 511),
    ("puppi_min",     PUPPI_MIN,     14, 1,      0, (1 << 14) - 1),
)


def reset_config(num_calo, num_track):
    """Shadow values after reset, keyed as the model's Bank."""
    config = {name: reset for name, _, _, reset, _, _ in SHADOW_FIELDS}
    config["calo_mask"] = 0
    config["track_mask"] = 0
    config["eta_offset"] = [0] * 4
    config["weight"] = [WEIGHT_ONE] * WEIGHTS
    return config


def config_writes(config, num_calo, num_track, previous=None):
    """Writes that load a configuration into the shadows, skipping values already held."""
    ops = []

    def put(addr, value, label):
        ops.append(write(addr, value, label=label))

    def changed(name, index=None):
        if previous is None:
            return True
        if index is None:
            return previous[name] != config[name]
        return previous[name][index] != config[name][index]

    if changed("calo_mask"):
        put(CALO_MASK, config["calo_mask"], "calo mask")
    if changed("track_mask"):
        put(TRACK_MASK, config["track_mask"], "track mask")
    for name, addr, _, _, _, _ in SHADOW_FIELDS:
        if changed(name):
            put(addr, config[name], name.replace("_", " "))
    for p in range(num_calo):
        if changed("eta_offset", p):
            put(ETA_OFFSET + 4 * p, config["eta_offset"][p], f"eta offset {p}")
    for i in range(WEIGHTS):
        if changed("weight", i):
            put(WEIGHT + 4 * i, config["weight"][i], f"weight {i}")
    return ops


def register_offsets(num_calo, num_track):
    """Every mapped register, in address order."""
    offsets = [ID, VERSION, SIZE, CONTROL, ALIGN_DELAY, STATUS, CALO_MASK, TRACK_MASK]
    offsets += [addr for _, addr, _, _, _, _ in SHADOW_FIELDS]
    offsets += [ETA_OFFSET + 4 * p for p in range(num_calo)]
    offsets += [FRAMING_STICKY, CRC_STICKY, ALIGN_STICKY, UPSTREAM_STICKY]
    offsets += [CROSSING_COUNT, EMPTY_COUNT, ORBIT_ERROR_COUNT, NO_VERTEX_COUNT, OVERFLOW_COUNT, PILEUP_COUNT]
    offsets += [base + 4 * p for base in (CALO_FRAMING_COUNT, CALO_ALIGN_COUNT, CALO_UPSTREAM_COUNT)
                for p in range(num_calo)]
    offsets += [base + 4 * t for base in (TRACK_FRAMING_COUNT, TRACK_CRC_COUNT, TRACK_ALIGN_COUNT)
                for t in range(num_track)]
    offsets += [WEIGHT + 4 * i for i in range(WEIGHTS)]
    return offsets


# -----------------------------------------------------------------------------
# Register accesses
# -----------------------------------------------------------------------------
class ApbOp:
    """One planned access. A cycle of None issues it as soon as the bus is free."""

    def __init__(self, write, addr, data=0, strb=0xF, cycle=None, label=""):
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.cycle = cycle
        self.label = label
        self.result = None
        self.access = None

    def __repr__(self):
        kind = "write" if self.write else "read"
        data = f" {self.data:#x} strb {self.strb:#x}" if self.write else ""
        return f"{kind} {self.addr:#05x}{data} ({self.label})"


def write(addr, data, strb=0xF, cycle=None, label=""):
    return ApbOp(True, addr, data, strb, cycle, label)


def read(addr, cycle=None, label=""):
    return ApbOp(False, addr, cycle=cycle, label=label)


# -----------------------------------------------------------------------------
# CRC-16 of a track frame
# -----------------------------------------------------------------------------
def crc16(beats):
    """CCITT 0x1021 from 0xFFFF over whole 64-bit beats, most significant bit first."""
    crc = 0xFFFF
    for beat in beats:
        for shift in range(56, -8, -8):
            crc ^= ((beat >> shift) & 0xFF) << 8
            for _ in range(8):
                crc = ((crc << 1) ^ 0x1021) & 0xFFFF if crc & 0x8000 else (crc << 1) & 0xFFFF
    return crc


def seal(beats):
    """Trailer with the CRC of the header and track beats."""
    return beats[:13] + [(TYPE_TRAILER << 62) | crc16(beats[:13])]


assert crc16([0x4000000000000123] + [0x8000000000000000] * 12) == 0x8F2D
assert crc16([0x4000000000000123, 0x800037FD050940C9] + [0x8000000000000000] * 11) == 0x2D47

# Bits that the block ignores
CALO_HEADER_JUNK = ((1 << 52) - 1) & ~((1 << 13) - 1) | (((1 << 64) - 1) & ~((1 << 55) - 1))
JET_JUNK = ((1 << 64) - 1) & ~((1 << 23) - 1)
TRACK_HEADER_JUNK = ((1 << 62) - 1) & ~((1 << 12) - 1)
TRACK_JUNK = ((1 << 62) - 1) & ~((1 << 46) - 1)


# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
def random_et(rng, scale=120.0):
    pick = rng.random()
    if pick < 0.85:
        return int(min(ET_MAX, rng.exponential(scale)))
    if pick < 0.97:
        return int(rng.integers(0, ET_MAX + 1))
    return int(rng.choice([0, 1, ET_MAX]))


def random_pt(rng, scale=25.0):
    pick = rng.random()
    if pick < 0.9:
        return int(min(PT_MAX, 1 + rng.exponential(scale)))
    if pick < 0.98:
        return int(rng.integers(0, PT_MAX + 1))
    return int(rng.choice([0, 255, 256, PT_MAX]))


class Event:
    """Clusters and tracks of one crossing, as the model's Jet and Track lists."""

    def __init__(self, jets, tracks, primary=None, pileup=()):
        self.jets = jets
        self.tracks = tracks
        self.primary = primary
        self.pileup = list(pileup)


def absent_jet():
    return Jet(False, 0, 0, 0)


def absent_track():
    return Track(False, 0, 0, 0, 0, 0, 0)


def random_event(rng, num_calo, num_track, eta_offsets, clusters=None, tracks=None, primary_share=0.45,
                 spread=6, neutral=False):
    """A primary vertex, pile-up vertices spread in z, random clusters and tracks near them.

    clusters and tracks give the number per input (None draws it). With
    neutral set, every cluster gets an ET above the sum of every track.
    """
    primary = int(rng.integers(-400, 401))
    pileup = [int(value) for value in rng.integers(-500, 501, int(rng.integers(1, 7)))]

    # Clusters at distinct positions of each input
    jets = []
    centres = []
    for p in range(num_calo):
        count = int(rng.integers(0, JETS + 1)) if clusters is None else clusters
        cells = rng.choice(RINGS * SECTORS, size=count, replace=False)
        row = []
        for cell in cells:
            eta, phi = int(cell) // SECTORS, int(cell) % SECTORS
            et = int(rng.integers(3000, ET_MAX + 1)) if neutral else random_et(rng)
            row.append(Jet(True, eta, phi, et))
            centres.append((8 * (eta + eta_offsets[p]) + 4, 8 * phi + 4))
        jets.append(row + [absent_jet() for _ in range(JETS - count)])

    # Tracks, most near a cluster, from the primary or a pile-up vertex
    eta_top = 8 * (RINGS + max(eta_offsets[:num_calo])) - 1
    links = []
    for t in range(num_track):
        count = int(rng.integers(0, TRACKS + 1)) if tracks is None else tracks
        slots = sorted(rng.choice(TRACKS, size=count, replace=False).tolist())
        row = [absent_track() for _ in range(TRACKS)]
        for k in slots:
            if centres and rng.random() < 0.8:
                eta_c, phi_c = centres[int(rng.integers(0, len(centres)))]
                eta = int(np.clip(eta_c + rng.integers(-spread, spread + 1), 0, 1023))
                phi = int((phi_c + rng.integers(-spread, spread + 1)) % PHI_FINE)
            else:
                eta = int(rng.integers(0, eta_top + 1))
                phi = int(rng.integers(0, PHI_FINE))
            vertex = primary if rng.random() < primary_share else pileup[int(rng.integers(0, len(pileup)))]
            z0 = int(np.clip(vertex + rng.integers(-10, 11), Z0_MIN, Z0_MAX))
            pt = int(rng.integers(1, 31)) if neutral else random_pt(rng)
            row[k] = Track(True, pt, eta, phi, z0, int(rng.integers(0, 2)), int(rng.integers(0, 8)))
        links.append(row)
    return Event(jets, links, primary, pileup)


def random_config(rng, num_calo, num_track):
    """Plausible cuts and weights, so that every kind of candidate appears."""
    config = reset_config(num_calo, num_track)
    config.update({
        "quality_min": int(rng.choice([0, 0, 1, 2, 3])),
        "pt_min": int(rng.choice([0, 1, 2, int(rng.integers(0, 8))])),
        "vertex_pt_cap": int(rng.choice([0x1FFF, int(rng.integers(20, 200)), int(rng.integers(1, 8192))])),
        "vertex_min": int(rng.choice([1, int(rng.integers(1, 60))])),
        "dz_max": int(rng.integers(8, 48)),
        "dr2_link": int(rng.integers(16, 256)),
        "calo_scale": int(rng.integers(64, 256)),
        "neutral_min": int(rng.choice([1, int(rng.integers(1, 40))])),
        "dr2_puppi": int(rng.integers(32, 256)),
        "dr2_min": int(rng.integers(1, 5)),
        "puppi_pt_cap": int(rng.choice([255, int(rng.integers(16, 256))])),
        "alpha_offset": int(rng.integers(100, 200)),
        "puppi_min": int(rng.choice([0, 1, int(rng.integers(1, 20))])),
    })
    config["eta_offset"] = [int(rng.integers(0, ETA_OFFSET_MAX + 1)) for _ in range(num_calo)] + \
        [0] * (4 - num_calo)

    # Weights rising from zero to one with some noise
    ramp = np.clip(np.arange(WEIGHTS) * 256 / 40 + rng.integers(-12, 13, WEIGHTS), 0, WEIGHT_ONE)
    config["weight"] = [int(value) for value in ramp]
    config["weight"][0] = 0
    return config
