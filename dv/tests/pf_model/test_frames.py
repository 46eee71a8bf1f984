# =============================================================================
# test_frames.py : CRC check values, frame bit positions and round trips
# =============================================================================
import numpy as np

from pjt_pf_model import (
    Candidate,
    Jet,
    OutputFrame,
    Track,
    cluster_frame_beats,
    crc16_beats,
    crc16_bytes,
    decode_output_frame,
    encode_output_frame,
    track_frame_beats,
)

CHECK_TRACK = 0x800037FD050940C9


# -----------------------------------------------------------------------------
# CRC
# -----------------------------------------------------------------------------
def test_crc_check_values():
    header = 0x4000000000000123
    blank = 0x8000000000000000
    assert crc16_beats([header] + [blank] * 12) == 0x8F2D
    assert crc16_beats([header, CHECK_TRACK] + [blank] * 11) == 0x2D47
    assert crc16_bytes(b"123456789") == 0x29B1


def test_crc_trailer_and_override():
    tracks = [Track(True, 100, 37, 5, -3, 1, 6)]
    beats = track_frame_beats(0x123, tracks)
    assert len(beats) == 14
    assert beats[0] == 0x4000000000000123
    assert beats[1] == CHECK_TRACK
    assert beats[2:13] == [0x8000000000000000] * 11
    assert beats[13] == 0xC000000000002D47
    assert track_frame_beats(0x123, tracks, crc=0x1234)[13] == 0xC000000000001234


# -----------------------------------------------------------------------------
# Input frames
# -----------------------------------------------------------------------------
def test_cluster_frame_bits():
    jets = [Jet(True, 13, 17, 0x1FFF), Jet(True, 1, 2, 3)]
    beats = cluster_frame_beats(0xABC, jets)
    assert len(beats) == 7
    assert beats[0] == 0xABC | 2 << 52
    assert beats[1] == 1 | 13 << 1 | 17 << 5 | 0x1FFF << 10
    assert beats[1] == 0x7FFE3B
    assert beats[2] == 0b1 | 0b0010 | 0b1000000 | 3 << 10
    assert beats[3:] == [0] * 4
    assert cluster_frame_beats(5, [], empty=True)[0] == 0x1005
    assert cluster_frame_beats(5, jets, jet_count=7)[0] == 5 | 7 << 52


def test_track_beat_fields():
    beats = track_frame_beats(0, [Track(True, 0x1FFF, 0x3FF, 143, -512, 1, 7), Track(False, 5, 0, 0, 511, 0, 0)])
    first = beats[1]
    assert first >> 62 == 0b10
    assert first & 1 == 1
    assert (first >> 1) & 0x1FFF == 0x1FFF
    assert (first >> 14) & 0x3FF == 0x3FF
    assert (first >> 24) & 0xFF == 143
    assert (first >> 32) & 0x3FF == 0x200
    assert (first >> 42) & 1 == 1
    assert (first >> 43) & 7 == 7
    assert (first >> 46) & 0xFFFF == 0
    assert beats[2] == 0x8000000000000000 | 5 << 1 | 511 << 32


# -----------------------------------------------------------------------------
# Output frame
# -----------------------------------------------------------------------------
def test_header_bits():
    frame = OutputFrame(
        bc=0xFFF,
        empty=True,
        orbit_start=True,
        epoch=1,
        vertex_valid=True,
        calo_bad_mask=0xA,
        track_bad_mask=0x5,
        vertex_bin=31,
        charged_count=48,
        neutral_count=24,
        ht=0xFFFFF,
    )
    header = encode_output_frame(frame)[0]
    flags = 1 << 12 | 1 << 13 | 1 << 14 | 1 << 15
    assert header == 0xFFF | flags | 0xA << 16 | 0x5 << 20 | 31 << 24 | 48 << 29 | 24 << 35 | 0xFFFFF << 40
    assert header == 0x0FFFFFC61F5AFFFF
    assert encode_output_frame(OutputFrame(bc=7, epoch=1))[0] == 0x4007


def test_candidate_bits():
    charged = Candidate(True, False, True, 8191, 1023, 143, -1, 1, 23, 47)
    neutral = Candidate(True, True, True, 16383, 1020, 140, 256, 0, 23, 71)
    beats = encode_output_frame(OutputFrame(candidates=[charged, neutral]))
    assert beats[1] == 1 | 1 << 2 | 8191 << 3 | 1023 << 17 | 143 << 27 | 0x3FF << 35 | 1 << 45 | 23 << 46 | 47 << 51
    assert beats[1] == 0x017DFFFC7FFEFFFD
    assert beats[2] == 0b111 | 16383 << 3 | 1020 << 17 | 140 << 27 | 256 << 35 | 23 << 46 | 71 << 51
    assert beats[3:] == [0] * 11
    decoded = decode_output_frame(beats)
    assert decoded.candidates[0] == charged
    assert decoded.candidates[1] == neutral
    assert decoded.candidates[2] == Candidate()


def random_candidate(rng):
    neutral = bool(rng.integers(2))
    return Candidate(
        valid=True,
        neutral=neutral,
        linked=True if neutral else bool(rng.integers(2)),
        pt=int(rng.integers(1 << 14)),
        eta=int(rng.integers(1 << 10)),
        phi=int(rng.integers(144)),
        z0_weight=int(rng.integers(257)) if neutral else int(rng.integers(-512, 512)),
        charge=0 if neutral else int(rng.integers(2)),
        cluster=int(rng.integers(24)),
        index=int(rng.integers(72)),
    )


def test_round_trips():
    rng = np.random.default_rng(3)
    for _ in range(300):
        count = int(rng.integers(14))
        frame = OutputFrame(
            bc=int(rng.integers(4096)),
            empty=bool(rng.integers(2)),
            orbit_start=bool(rng.integers(2)),
            epoch=int(rng.integers(2)),
            vertex_valid=bool(rng.integers(2)),
            calo_bad_mask=int(rng.integers(16)),
            track_bad_mask=int(rng.integers(16)),
            vertex_bin=int(rng.integers(32)),
            charged_count=int(rng.integers(49)),
            neutral_count=int(rng.integers(25)),
            ht=int(rng.integers(1 << 20)),
            candidates=[random_candidate(rng) for _ in range(count)] + [Candidate()] * (13 - count),
        )
        beats = encode_output_frame(frame)
        assert all(beat >> 60 == 0 for beat in beats[:1]) and all(beat >> 58 == 0 for beat in beats[1:])
        assert decode_output_frame(beats) == frame
        assert encode_output_frame(decode_output_frame(beats)) == beats
