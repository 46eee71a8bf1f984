# =============================================================================
# test_timer.py : lock, marker acceptance, apply, resync and drain
# =============================================================================
from pjt_bdt_model import Classifier
from stimulus import ADDR, CROSSING, Stimulus

MARKER = 100
LATENCY = 4 + 39


def run(stim):
    return Classifier(2, 1).run(stim.record())


def starts(result):
    return [(x.start, x.bc, x.orbit_start, x.epoch) for x in result.crossings]


def orbit_errors(result):
    return [cycle for cycle, kind, _ in result.events if kind == "orbit"]


def locked(delay, cycles=1400):
    stim = Stimulus(2, cycles)
    stim.write(ADDR["ALIGN_DELAY"], delay)
    stim.marker_at(MARKER)
    return stim, MARKER + 1 + delay


def test_lock_delays():
    for delay in (0, 1, 60, 255):
        stim, s0 = locked(delay)
        stim.read(ADDR["STATUS"], cycle=s0 - 2)
        stim.read(ADDR["STATUS"], cycle=s0 - 1)
        result = run(stim)
        assert result.crossings[0].start == s0
        assert result.crossings[0].bc == 0 and result.crossings[0].orbit_start
        assert all(b.start - a.start == CROSSING for a, b in zip(result.crossings, result.crossings[1:]))
        assert result.beats[0][0] == s0 + LATENCY
        before, at = result.apb[1][1], result.apb[2][1]
        assert before & 1 == 0 and at & 1 == 1
        if delay > 1:
            assert before & 4


def test_orbit_of_eight_crossings():
    stim, s0 = locked(20)
    for orbit in range(1, 6):
        stim.marker_at(MARKER + orbit * 8 * CROSSING)
    result = run(stim)
    assert orbit_errors(result) == []
    bcs = [x.bc for x in result.crossings[:48]]
    assert bcs == list(range(8)) * 6
    epochs = [x.epoch for x in result.crossings if x.orbit_start]
    assert epochs[:6] == [1, 0, 1, 0, 1, 0]
    assert result.applies[1][0] == s0 + 8 * CROSSING


def test_rejected_markers():
    cases = {
        "off phase": [MARKER + 8 * CROSSING + 3],
        "orbit of 6": [MARKER + 6 * CROSSING],
        "orbit of 4": [MARKER + 4 * CROSSING],
        "while lock pending": [MARKER + 10],
    }
    for name, markers in cases.items():
        stim, _ = locked(20)
        for marker in markers:
            stim.marker_at(marker)
        result = run(stim)
        assert orbit_errors(result) == [markers[0] + 2], name
        assert sum(x.orbit_start for x in result.crossings) == 1, name
        assert result.registers[ADDR["ORBIT_ERROR_COUNT"]] == 1


def test_second_pending_marker():
    # The first marker names bc 24, the second comes 8 crossings later while it waits
    stim, s0 = locked(255)
    first = MARKER + 24 * CROSSING
    stim.marker_at(first)
    stim.marker_at(first + 8 * CROSSING)
    result = run(stim)
    assert orbit_errors(result) == [first + 8 * CROSSING + 2]
    assert [x.start for x in result.crossings if x.orbit_start] == [s0, s0 + 24 * CROSSING]


def test_apply_hold_keeps_epoch():
    stim, s0 = locked(20)
    stim.write(ADDR["CONTROL"], 4)
    stim.write(ADDR["INPUT_MASK"], 1)
    stim.marker_at(MARKER + 8 * CROSSING)
    stim.write(ADDR["CONTROL"], 0, cycle=s0 + 9 * CROSSING)
    stim.marker_at(MARKER + 16 * CROSSING)
    result = run(stim)
    orbit_starts = [x for x in result.crossings if x.orbit_start]
    # The hold is set before the lock, so the lock applies nothing either
    assert [x.epoch for x in orbit_starts] == [0, 0, 1]
    assert [x.bank.input_mask for x in orbit_starts] == [0, 0, 1]


def test_shadow_write_at_apply_cycle():
    stim, s0 = locked(20)
    apply_cycle = s0 + 8 * CROSSING
    stim.marker_at(MARKER + 8 * CROSSING)
    stim.marker_at(MARKER + 16 * CROSSING)
    stim.write(ADDR["INPUT_MASK"], 1, cycle=apply_cycle - 5)
    stim.write(ADDR["HT_THRESHOLD"], 5, cycle=apply_cycle - 2)
    result = run(stim)
    assert result.apb[1][0] == apply_cycle - 3 and result.apb[2][0] == apply_cycle
    banks = [x.bank for x in result.crossings if x.orbit_start]
    assert banks[1].input_mask == 1 and banks[1].ht_threshold == 0
    assert banks[2].ht_threshold == 5


def test_resync_and_drain():
    stim, s0 = locked(20)
    t = s0 + 5 * CROSSING + 3
    stim.write(ADDR["CONTROL"], 1, cycle=t - 2)
    stim.marker_at(t)
    stim.marker_at(t + 40)
    stim.marker_at(t + 80)
    stim.marker_at(t + 81)
    stim.read(ADDR["STATUS"], cycle=t + 10)
    result = run(stim)
    assert result.apb[1][0] == t
    assert orbit_errors(result) == []
    first = [x for x in result.crossings if x.start <= t]
    assert len(first) == 6
    later = [x for x in result.crossings if x.start > t]
    assert later[0].start == t + 81 + 1 + 20 and later[0].bc == 0
    assert len(result.beats) == len([x for x in result.crossings if x.start + LATENCY < 1400])
    status = result.apb[2][1]
    assert status & 3 == 2


def test_resync_drops_pending_marker():
    stim, s0 = locked(100)
    marker = MARKER + 8 * CROSSING
    stim.marker_at(marker)
    stim.write(ADDR["CONTROL"], 1, cycle=marker + 10)
    result = run(stim)
    assert sum(x.orbit_start for x in result.crossings) == 1
    assert len(result.applies) == 1
