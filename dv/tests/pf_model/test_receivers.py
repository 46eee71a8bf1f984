# =============================================================================
# test_receivers.py : cluster and track framing, CRC and buffer writes
# =============================================================================
import copy

import pytest

from pjt_pf_model import Jet, Track, cluster_frame_beats, track_frame_beats
from pjt_pf_model.receivers import CRC, FRAMING, HUNTING, IDLE, ClusterReceiver, TrackReceiver

LOW = None
HEADER_ONLY = 0x4000000000000000
TRACK_BEAT = 0x8000000000000000
TRAILER_BEAT = 0xC000000000000000


def feed(receiver, beats, clears=(), flushes=()):
    """Step a receiver from cycle 0, one beat or LOW per cycle.

    Returns the errors as (kind, shown, recorded) and the slots as a read
    sees them in every cycle, plus the cycle after the last.
    """
    errors = []
    seen = []
    for cycle, beat in enumerate(beats):
        seen.append(copy.deepcopy(receiver.slots))
        for when, slot in clears:
            if when == cycle:
                receiver.clear(slot)
        if cycle in flushes:
            receiver.flush()
        valid, data = (0, 0) if beat is LOW else (1, beat)
        errors += [tuple(error) for error in receiver.step(cycle, valid, data)]
    seen.append(copy.deepcopy(receiver.slots))
    return errors, seen


def jets(count):
    return [Jet(True, 1, 2, 10 + j) for j in range(count)]


# -----------------------------------------------------------------------------
# Cluster receiver
# -----------------------------------------------------------------------------
def test_cluster_frame_writes():
    # Low in 0, header in 1, jet beats in 2 to 7, low in 8
    frame = cluster_frame_beats(0x13, jets(4), empty=True)
    errors, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW, LOW, LOW])
    assert errors == []
    slot = 0x13 % 4
    assert not seen[2][slot].tag_valid
    assert seen[3][slot].tag_valid and seen[3][slot].tag == 0x13 and seen[3][slot].empty
    for j in range(6):
        assert seen[3 + j][slot].entries[j] == 0
        assert seen[4 + j][slot].entries[j] == frame[1 + j]
    assert not seen[9][slot].good and seen[10][slot].good


@pytest.mark.parametrize("run", [1, 2, 3, 4, 5, 6])
def test_cluster_short_run(run):
    frame = cluster_frame_beats(5, jets(6))[:run]
    errors, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW] * 4)
    low = 1 + run
    assert errors == [(FRAMING, low, low + 2)]
    assert seen[-1][1].tag_valid and not seen[-1][1].good


@pytest.mark.parametrize("run", [8, 9, 14])
def test_cluster_long_run_counted_once(run):
    frame = cluster_frame_beats(6, jets(6))
    beats = frame + [frame[1]] * (run - 7)
    errors, seen = feed(ClusterReceiver(), [LOW] + beats + [LOW] * 4)
    assert errors == [(FRAMING, 8, 10)]
    assert seen[-1][2].tag_valid and not seen[-1][2].good


def test_cluster_valid_not_prefix():
    frame = cluster_frame_beats(7, [Jet(True, 1, 1, 5), Jet(), Jet(True, 2, 2, 6)], jet_count=2)
    errors, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW] * 4)
    assert errors == [(FRAMING, 8, 10)]
    assert not seen[-1][3].good


@pytest.mark.parametrize("count", [0, 2, 4, 7])
def test_cluster_jet_count_mismatch(count):
    frame = cluster_frame_beats(8, jets(3), jet_count=count)
    errors, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW] * 4)
    assert errors == [(FRAMING, 8, 10)]
    assert not seen[-1][0].good


def test_cluster_all_six_and_none():
    for count in (0, 6):
        errors, seen = feed(ClusterReceiver(), [LOW] + cluster_frame_beats(9, jets(count)) + [LOW] * 3)
        assert errors == [] and seen[-1][1].good


@pytest.mark.parametrize("position", range(8))
def test_cluster_reset_mid_frame(position):
    # The receiver leaves reset at beat position 0 to 6 of a frame, or on its low cycle
    cut = cluster_frame_beats(2, jets(6))
    beats = cut[position:] + [LOW] + cluster_frame_beats(3, jets(2)) + [LOW, LOW, LOW]
    errors, seen = feed(ClusterReceiver(), beats)
    assert errors == []
    assert not seen[-1][2].tag_valid
    assert seen[-1][3].good and seen[-1][3].tag == 3


def test_cluster_clear_meets_good_and_header():
    # Good flag made in cycle 9 (low in 8) meets a clear of the same slot
    frame = cluster_frame_beats(4, jets(1))
    _, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW] * 3, clears=[(9, 0)])
    assert seen[-1][0].tag_valid is False and seen[-1][0].good is False

    # Header made in cycle 2 meets a clear of its slot and keeps its tag
    _, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW] * 3, clears=[(2, 0)])
    assert seen[-1][0].tag_valid and seen[-1][0].good


def test_cluster_flush_loses_writes_of_its_cycle():
    # Header at 1 is made in 2; the flush in 2 loses it, and the jets made later stay
    frame = cluster_frame_beats(4, jets(2))
    _, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW] * 3, flushes=[2])
    assert not seen[-1][0].tag_valid and seen[-1][0].good
    assert seen[-1][0].entries[1] == frame[2]

    # A flush in 10 clears the good flag seen from 10
    _, seen = feed(ClusterReceiver(), [LOW] + frame + [LOW] * 3, flushes=[10])
    assert seen[10][0].good and not seen[11][0].good and not seen[11][0].tag_valid


# -----------------------------------------------------------------------------
# Track receiver
# -----------------------------------------------------------------------------
def tracks(count):
    return [Track(True, 20 + k, 30, 40, -k, k & 1, 5) for k in range(count)]


def test_track_frame_writes():
    # Low in 0, header in 1, tracks in 2 to 13, trailer in 14
    frame = track_frame_beats(0x21, tracks(3))
    receiver = TrackReceiver()
    errors, seen = feed(receiver, [LOW] + frame + [LOW] * 4)
    assert errors == []
    slot = 0x21 % 4
    assert not seen[2][slot].tag_valid and seen[3][slot].tag_valid and seen[3][slot].tag == 0x21
    for k in range(12):
        assert seen[3 + k][slot].entries[k] == 0
        assert seen[4 + k][slot].entries[k] == frame[1 + k] & ((1 << 46) - 1)
    assert not seen[16][slot].good and seen[17][slot].good
    assert receiver.state == IDLE


def test_track_header_clears_only_valid():
    frame = track_frame_beats(1, tracks(12))
    receiver = TrackReceiver()
    feed(receiver, [LOW] + frame + [LOW])
    stale = [entry for entry in receiver.slots[1].entries]
    _, seen = feed(receiver, [LOW] + track_frame_beats(5, [])[:1] + [LOW])
    assert seen[-1][1].entries == [entry & ~1 for entry in stale]
    assert seen[-1][1].tag == 5 and not seen[-1][1].good


def test_track_back_to_back_and_crc_error():
    frames = [track_frame_beats(bc, tracks(bc)) for bc in range(4)]
    frames[1] = track_frame_beats(1, tracks(1), crc=frames[1][13] & 0xFFFF ^ 0x0001)
    beats = [LOW] + sum(frames, []) + [LOW] * 4
    errors, seen = feed(TrackReceiver(), beats)
    trailer = 1 + 14 + 13
    assert errors == [(CRC, trailer, trailer + 2)]
    assert [seen[-1][bc].good for bc in range(4)] == [True, False, True, True]
    assert all(seen[-1][bc].tag_valid and seen[-1][bc].tag == bc for bc in range(4))


def test_track_silent_link():
    errors, seen = feed(TrackReceiver(), [LOW] * 40)
    assert errors == [] and not any(slot.tag_valid for slot in seen[-1])


@pytest.mark.parametrize(
    "position,beat",
    [
        (0, TRACK_BEAT),
        (0, TRAILER_BEAT),
        (0, 0x0),
        (1, HEADER_ONLY | 7),
        (5, 0x0),
        (5, TRAILER_BEAT),
        (12, TRAILER_BEAT),
        (13, TRACK_BEAT),
        (13, HEADER_ONLY),
    ],
)
def test_track_wrong_type(position, beat):
    # The beat at a frame position replaced by a beat of another type
    frame = track_frame_beats(2, tracks(2))
    frame[position] = beat
    following = track_frame_beats(3, tracks(1))
    beats = [LOW] + frame + following + [LOW] * 4
    receiver = TrackReceiver()
    errors, seen = feed(receiver, beats)
    assert errors[0] == (FRAMING, 1 + position, 3 + position)
    assert len(errors) == 1
    # Hunting ends at the trailer of the damaged frame, so the next frame is taken
    if position != 13:
        assert seen[-1][3].good
    assert not seen[-1][2].good


def test_track_wrong_type_at_trailer_hunts_through_next_frame():
    # A track-typed beat at position 13 leaves the receiver hunting over the next header
    frame = track_frame_beats(2, tracks(2))
    frame[13] = TRACK_BEAT
    beats = [LOW] + frame + track_frame_beats(3, []) + track_frame_beats(4, []) + [LOW] * 4
    errors, seen = feed(TrackReceiver(), beats)
    assert errors == [(FRAMING, 14, 16)]
    assert not seen[-1][3].tag_valid and seen[-1][0].good and seen[-1][0].tag == 4


def test_track_valid_dropped():
    # Valid low at position 6, the rest of the frame never sent
    frame = track_frame_beats(2, tracks(2))
    beats = [LOW] + frame[:6] + [LOW] * 8 + track_frame_beats(3, []) + [LOW] * 4
    receiver = TrackReceiver()
    errors, seen = feed(receiver, beats)
    assert errors == [(FRAMING, 7, 9)]
    assert seen[-1][2].tag_valid and not seen[-1][2].good and seen[-1][3].good


def test_track_valid_dropped_then_beats_go_on():
    # Counted for the low cycle and for the next beat, which is not a header
    frame = track_frame_beats(2, tracks(2))
    beats = [LOW] + frame[:6] + [LOW] + frame[6:] + track_frame_beats(3, []) + [LOW] * 4
    errors, seen = feed(TrackReceiver(), beats)
    assert errors == [(FRAMING, 7, 9), (FRAMING, 8, 10)]
    assert seen[-1][3].good and not seen[-1][2].good


def test_track_header_inside_frame_loses_its_frame():
    # The second frame starts at position 8 of the first
    first = track_frame_beats(2, tracks(2))
    second = track_frame_beats(3, tracks(2))
    beats = [LOW] + first[:8] + second + track_frame_beats(4, []) + [LOW] * 4
    errors, seen = feed(TrackReceiver(), beats)
    assert errors == [(FRAMING, 9, 11)]
    assert not seen[-1][3].tag_valid and seen[-1][0].good


@pytest.mark.parametrize("position", range(15))
def test_track_reset_mid_frame(position):
    # Back-to-back frames entered at position 0 to 13 of the first, or after it
    stream = sum((track_frame_beats(bc, tracks(1)) for bc in range(1, 5)), []) + [LOW] * 4
    receiver = TrackReceiver()
    assert receiver.state == HUNTING
    errors, seen = feed(receiver, stream[position:])
    assert errors == []
    # A stream entered at a header loses that frame too
    first_taken = 3 if position == 14 else 2
    assert not seen[-1][1].tag_valid
    assert all(seen[-1][bc % 4].good for bc in range(first_taken, 5))


def test_track_clear_meets_good_and_header():
    # Good of a trailer at 14 is made in 16
    frame = track_frame_beats(4, [])
    _, seen = feed(TrackReceiver(), [LOW] + frame + [LOW] * 4, clears=[(16, 0)])
    assert not seen[-1][0].good and not seen[-1][0].tag_valid
    _, seen = feed(TrackReceiver(), [LOW] + frame + [LOW] * 4, clears=[(15, 0)])
    assert seen[-1][0].good and not seen[-1][0].tag_valid
    _, seen = feed(TrackReceiver(), [LOW] + frame + [LOW] * 4, clears=[(2, 0)])
    assert seen[-1][0].good and seen[-1][0].tag_valid


def test_track_flush_loses_good_of_its_cycle():
    frame = track_frame_beats(4, [])
    _, seen = feed(TrackReceiver(), [LOW] + frame + [LOW] * 4, flushes=[16])
    assert not seen[-1][0].good and not seen[-1][0].tag_valid
    _, seen = feed(TrackReceiver(), [LOW] + frame + [LOW] * 4, flushes=[17])
    assert not seen[-1][0].good and seen[17][0].good
