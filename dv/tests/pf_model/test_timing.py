# =============================================================================
# test_timing.py : latency, windows, verdict and crossing timer
# =============================================================================
from pjt_pf_model import CrossingTimer, first_crossing_start, groups, header_cycle, latency, verdict
from pjt_pf_model.timing import CALO_HEADER_WINDOW, TRACK_HEADER_WINDOW, beat_cycles, read_flags

CROSSING = 14
MARKER = 100


def test_latency_table():
    assert [groups(p) for p in range(1, 5)] == [2, 3, 5, 6]
    assert [latency(p) for p in range(1, 5)] == [44, 45, 47, 48]
    for p in range(1, 5):
        s = 1000
        assert header_cycle(s, p) == s + 39 + groups(p)
        assert beat_cycles(s, p)[-1] - (s + 10) == latency(p)
    assert first_crossing_start(100, 0) == 101
    assert first_crossing_start(100, 255) == 356


def test_windows():
    assert TRACK_HEADER_WINDOW == (-44, -3)
    assert CALO_HEADER_WINDOW == (-44, 4)


def test_verdict_window_edges():
    for offset, good in ((-45, False), (-44, True), (-3, True), (-2, False), (None, False)):
        result = verdict([True], [0], [True], [offset])
        assert result.good == ([True], [good])
        assert result.track_bad_mask == (0 if good else 1) and result.empty == (not good)
    for offset, good in ((-45, False), (-44, True), (4, True), (5, False)):
        result = verdict([True], [offset], [True], [-3])
        assert result.good == ([good], [True]) and result.calo_bad_mask == (0 if good else 1)


def test_verdict_masks_and_errors():
    result = verdict([True, False], [0, 0], [True, True, True], [-10, -10, -10])
    assert result.calo_bad_mask == 0x2 and result.track_bad_mask == 0 and result.empty

    masked = verdict([True, False], [0, 0], [True, False, True], [-10, -10, -10], calo_mask=0x2, track_mask=0x2)
    assert masked.calo_bad_mask == 0x2 and masked.track_bad_mask == 0x2 and not masked.empty
    assert read_flags(masked.good[0], 0x2) == [True, False]
    assert read_flags([True, True, True], 0x2) == [True, False, True]

    upstream = verdict([True], [0], [True], [-10], calo_upstream_empty=[True])
    assert upstream.calo_bad_mask == 1 and upstream.empty
    assert not verdict([True], [0], [True], [-10], calo_mask=1, calo_upstream_empty=[True]).empty


# -----------------------------------------------------------------------------
# Crossing timer
# -----------------------------------------------------------------------------
def locked(delay, markers=(), resyncs=(), hold=(), cycles=1400):
    timer = CrossingTimer([MARKER, *markers], resyncs, align_delay=[(0, delay)], apply_hold=hold)
    return timer.run(cycles), MARKER + 1 + delay


def test_lock():
    for delay in (0, 1, 60, 255):
        result, s0 = locked(delay)
        assert result.crossings[0].start == s0 and result.locks == [s0]
        assert result.starts()[:3] == [(s0, 0, True, 1), (s0 + 14, 1, False, 1), (s0 + 28, 2, False, 1)]
        assert result.applies == [s0] and result.orbit_error_count == 0


def test_delay_sampled_after_marker():
    timer = CrossingTimer([MARKER], align_delay=[(0, 5), (MARKER + 1, 30), (MARKER + 2, 90)])
    assert timer.run(300).crossings[0].start == MARKER + 31


def test_orbits_of_eight():
    result, s0 = locked(20, [MARKER + k * 8 * CROSSING for k in range(1, 6)])
    assert result.orbit_errors == []
    assert [x.bc for x in result.crossings[:48]] == list(range(8)) * 6
    assert [x.epoch for x in result.crossings if x.orbit_start] == [1, 0, 1, 0, 1, 0]
    assert result.applies[1] == s0 + 8 * CROSSING


def test_rejected_markers():
    cases = {
        "off phase": MARKER + 8 * CROSSING + 3,
        "orbit of 6": MARKER + 6 * CROSSING,
        "orbit of 4": MARKER + 4 * CROSSING,
        "orbit of 12 is fine": None,
        "while lock pending": MARKER + 10,
    }
    for name, marker in cases.items():
        if marker is None:
            result, _ = locked(20, [MARKER + 12 * CROSSING])
            assert result.orbit_errors == [], name
            assert sum(x.orbit_start for x in result.crossings) == 2, name
            continue
        result, _ = locked(20, [marker])
        assert result.orbit_errors == [marker + 2], name
        assert sum(x.orbit_start for x in result.crossings) == 1, name


def test_second_pending_marker():
    # The first marker names bc 24 and waits 256 cycles, the second comes while it waits
    first = MARKER + 24 * CROSSING
    result, s0 = locked(255, [first, first + 8 * CROSSING])
    assert result.orbit_errors == [first + 8 * CROSSING + 2]
    assert [x.start for x in result.crossings if x.orbit_start] == [s0, s0 + 24 * CROSSING]


def test_apply_hold():
    # Hold from before the lock, released after the second orbit start
    s0 = MARKER + 1 + 20
    markers = [MARKER + 8 * CROSSING, MARKER + 16 * CROSSING]
    result, _ = locked(20, markers, hold=[(0, 1), (s0 + 9 * CROSSING, 0)])
    orbit_starts = [x for x in result.crossings if x.orbit_start]
    assert [x.epoch for x in orbit_starts] == [0, 0, 1]
    assert result.applies == [s0 + 16 * CROSSING]

    # A release that takes effect in the start cycle itself counts
    result, _ = locked(20, markers[:1], hold=[(0, 1), (s0 + 8 * CROSSING, 0)])
    assert [x.epoch for x in result.crossings if x.orbit_start] == [0, 1]


def test_resync_and_drain():
    s0 = MARKER + 21
    t = s0 + 5 * CROSSING + 3
    result, _ = locked(20, [t, t + 40, t + 80, t + 81, t + 95], resyncs=[t])
    assert result.orbit_errors == [t + 97]
    assert len([x for x in result.crossings if x.start <= t]) == 6
    later = [x for x in result.crossings if x.start > t]
    assert later[0].start == t + 81 + 1 + 20 and later[0].bc == 0 and later[0].orbit_start
    assert result.locks == [s0, t + 102]


def test_resync_in_start_cycle():
    s0 = MARKER + 21
    t = s0 + 3 * CROSSING
    result, _ = locked(20, resyncs=[t])
    assert [x.start for x in result.crossings] == [s0 + k * CROSSING for k in range(4)]


def test_resync_drops_pending_marker_and_lock():
    marker = MARKER + 8 * CROSSING
    result, _ = locked(100, [marker], resyncs=[marker + 10])
    assert sum(x.orbit_start for x in result.crossings) == 1
    assert len(result.applies) == 1 and result.orbit_errors == []

    result, _ = locked(100, resyncs=[MARKER + 50])
    assert result.crossings == [] and result.applies == []

    # Resync during a drain starts it again
    result, _ = locked(100, [MARKER + 160, MARKER + 181], resyncs=[MARKER + 50, MARKER + 100])
    assert result.orbit_errors == []
    assert result.crossings[0].start == MARKER + 181 + 101


def test_bunch_counter_wraps():
    result, s0 = locked(0, cycles=MARKER + 1 + 4097 * CROSSING + 1)
    assert [x.bc for x in result.crossings[4094:4098]] == [4094, 4095, 0, 1]
    assert not result.crossings[4096].orbit_start
