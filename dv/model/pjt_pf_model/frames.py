# =============================================================================
# frames.py : input and output frames of the correlator
# =============================================================================
from dataclasses import dataclass, field

JETS = 6
TRACKS = 12
CANDIDATES = 13
CLUSTER_FRAME_BEATS = 1 + JETS
TRACK_FRAME_BEATS = 1 + TRACKS + 1
OUTPUT_FRAME_BEATS = 1 + CANDIDATES

TYPE_HEADER = 0b01
TYPE_TRACK = 0b10
TYPE_TRAILER = 0b11
TYPE_SHIFT = 62

CRC_POLY = 0x1021
CRC_INIT = 0xFFFF

BEAT_MASK = (1 << 64) - 1


def bits(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def place(value, low, width):
    return (int(value) & ((1 << width) - 1)) << low


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Cluster frames
# -----------------------------------------------------------------------------
@dataclass
class Jet:
    """One jet beat of a jet processor frame (3.1)."""

    valid: bool = False
    eta: int = 0
    phi: int = 0
    et: int = 0


def jet_beat(jet):
    return place(jet.valid, 0, 1) | place(jet.eta, 1, 4) | place(jet.phi, 5, 5) | place(jet.et, 10, 13)


def decode_jet_beat(beat):
    return Jet(bool(bits(beat, 0, 1)), bits(beat, 1, 4), bits(beat, 5, 5), bits(beat, 10, 13))


def cluster_header(bc, empty, jet_count):
    return place(bc, 0, 12) | place(empty, 12, 1) | place(jet_count, 52, 3)


def cluster_frame_beats(bc, jets, empty=False, jet_count=None):
    """Header and six jet beats of a cluster frame (3.1).

    Missing jets are sent as zero beats. JET_COUNT defaults to the number
    of jets with VALID set, which a well-formed frame has as a prefix.
    """
    if len(jets) > JETS:
        raise ValueError(f"{len(jets)} jets in one frame")
    padded = list(jets) + [Jet()] * (JETS - len(jets))
    if jet_count is None:
        jet_count = sum(1 for jet in padded if jet.valid)
    return [cluster_header(bc, empty, jet_count)] + [jet_beat(jet) for jet in padded]


# -----------------------------------------------------------------------------
# Track frames
# -----------------------------------------------------------------------------
@dataclass
class Track:
    """One track of a track link frame (3.2), z0 as a signed value."""

    valid: bool = False
    pt: int = 0
    eta: int = 0
    phi: int = 0
    z0: int = 0
    charge: int = 0
    quality: int = 0


def track_word(track):
    """Bits [45:0] of a track beat (3.2)."""
    return (
        place(track.valid, 0, 1)
        | place(track.pt, 1, 13)
        | place(track.eta, 14, 10)
        | place(track.phi, 24, 8)
        | place(track.z0, 32, 10)
        | place(track.charge, 42, 1)
        | place(track.quality, 43, 3)
    )


def decode_track_word(word):
    return Track(
        valid=bool(bits(word, 0, 1)),
        pt=bits(word, 1, 13),
        eta=bits(word, 14, 10),
        phi=bits(word, 24, 8),
        z0=signed(bits(word, 32, 10), 10),
        charge=bits(word, 42, 1),
        quality=bits(word, 43, 3),
    )


def typed(kind, payload):
    return (kind << TYPE_SHIFT) | payload


def crc16_byte_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
        table.append(crc)
    return table


CRC_TABLE = crc16_byte_table()


def crc16_bytes(data, crc=CRC_INIT):
    """CRC-16 with polynomial 0x1021, no reflection and no final XOR (3.2)."""
    for byte in bytes(data):
        crc = ((crc << 8) & 0xFFFF) ^ CRC_TABLE[(crc >> 8) ^ byte]
    return crc


def crc16_beats(beats):
    """CRC of whole 64-bit beats, each fed as eight bytes from bit 63 down (3.2)."""
    data = b"".join((int(beat) & BEAT_MASK).to_bytes(8, "big") for beat in beats)
    return crc16_bytes(data)


def track_frame_beats(bc, tracks, crc=None):
    """Header, 12 track beats and trailer of a track frame (3.2).

    The CRC covers the header and the track beats and is computed unless
    given. Missing tracks are sent as absent tracks.
    """
    if len(tracks) > TRACKS:
        raise ValueError(f"{len(tracks)} tracks in one frame")
    padded = list(tracks) + [Track()] * (TRACKS - len(tracks))
    beats = [typed(TYPE_HEADER, place(bc, 0, 12))]
    beats += [typed(TYPE_TRACK, track_word(track)) for track in padded]
    if crc is None:
        crc = crc16_beats(beats)
    beats.append(typed(TYPE_TRAILER, place(crc, 0, 16)))
    return beats


# -----------------------------------------------------------------------------
# Output frame
# -----------------------------------------------------------------------------
@dataclass
class Candidate:
    """One candidate beat (7.3).

    z0_weight holds Z0 as a signed value for a charged candidate and the
    weight W for a neutral one.
    """

    valid: bool = False
    neutral: bool = False
    linked: bool = False
    pt: int = 0
    eta: int = 0
    phi: int = 0
    z0_weight: int = 0
    charge: int = 0
    cluster: int = 0
    index: int = 0


@dataclass
class OutputFrame:
    """Header fields and the 13 candidate slots of an output frame (7.2, 7.3)."""

    bc: int = 0
    empty: bool = False
    orbit_start: bool = False
    epoch: int = 0
    vertex_valid: bool = False
    calo_bad_mask: int = 0
    track_bad_mask: int = 0
    vertex_bin: int = 0
    charged_count: int = 0
    neutral_count: int = 0
    ht: int = 0
    candidates: list = field(default_factory=lambda: [Candidate() for _ in range(CANDIDATES)])


def header_beat(frame):
    return (
        place(frame.bc, 0, 12)
        | place(frame.empty, 12, 1)
        | place(frame.orbit_start, 13, 1)
        | place(frame.epoch, 14, 1)
        | place(frame.vertex_valid, 15, 1)
        | place(frame.calo_bad_mask, 16, 4)
        | place(frame.track_bad_mask, 20, 4)
        | place(frame.vertex_bin, 24, 5)
        | place(frame.charged_count, 29, 6)
        | place(frame.neutral_count, 35, 5)
        | place(frame.ht, 40, 20)
    )


def candidate_beat(candidate):
    if not candidate.valid:
        return 0
    return (
        place(1, 0, 1)
        | place(candidate.neutral, 1, 1)
        | place(candidate.linked, 2, 1)
        | place(candidate.pt, 3, 14)
        | place(candidate.eta, 17, 10)
        | place(candidate.phi, 27, 8)
        | place(candidate.z0_weight, 35, 10)
        | place(candidate.charge, 45, 1)
        | place(candidate.cluster, 46, 5)
        | place(candidate.index, 51, 7)
    )


def decode_candidate(beat):
    if not bits(beat, 0, 1):
        return Candidate()
    neutral = bool(bits(beat, 1, 1))
    z0_weight = bits(beat, 35, 10) if neutral else signed(bits(beat, 35, 10), 10)
    return Candidate(
        valid=True,
        neutral=neutral,
        linked=bool(bits(beat, 2, 1)),
        pt=bits(beat, 3, 14),
        eta=bits(beat, 17, 10),
        phi=bits(beat, 27, 8),
        z0_weight=z0_weight,
        charge=bits(beat, 45, 1),
        cluster=bits(beat, 46, 5),
        index=bits(beat, 51, 7),
    )


def encode_output_frame(frame):
    """The 14 beats of an output frame, header first (7.1 to 7.3)."""
    if len(frame.candidates) > CANDIDATES:
        raise ValueError(f"{len(frame.candidates)} candidates in one frame")
    padded = list(frame.candidates) + [Candidate()] * (CANDIDATES - len(frame.candidates))
    return [header_beat(frame)] + [candidate_beat(candidate) for candidate in padded]


def decode_output_frame(beats):
    """Fields of an output frame (7.2, 7.3).

    Reserved bits are not decoded, so a check of the whole frame compares
    the beats with encode_output_frame of the expected frame.
    """
    if len(beats) != OUTPUT_FRAME_BEATS:
        raise ValueError(f"an output frame has {OUTPUT_FRAME_BEATS} beats, not {len(beats)}")
    header = int(beats[0])
    return OutputFrame(
        bc=bits(header, 0, 12),
        empty=bool(bits(header, 12, 1)),
        orbit_start=bool(bits(header, 13, 1)),
        epoch=bits(header, 14, 1),
        vertex_valid=bool(bits(header, 15, 1)),
        calo_bad_mask=bits(header, 16, 4),
        track_bad_mask=bits(header, 20, 4),
        vertex_bin=bits(header, 24, 5),
        charged_count=bits(header, 29, 6),
        neutral_count=bits(header, 35, 5),
        ht=bits(header, 40, 20),
        candidates=[decode_candidate(int(beat)) for beat in beats[1:]],
    )
