# =============================================================================
# test_block.py : framing, verdict, counters, resync and reset at the pins
# =============================================================================
import pytest
from blocks import ADDR, CROSSING, FIRST_START, MARKER, Scenario, empty_header, frame_at, plain_header

from pjt_pf_model import Jet, Track, cluster_frame_beats, track_frame_beats
from pjt_pf_model.block import Block, Stimulus

STATUS = ADDR["STATUS"]
LOCKED, DRAINING, PENDING, EPOCH = 1, 2, 4, 8


def counters(result, **expected):
    """Every counter and sticky word, zero unless given by name."""
    names = [
        "CROSSING_COUNT",
        "EMPTY_COUNT",
        "ORBIT_ERROR_COUNT",
        "NO_VERTEX_COUNT",
        "OVERFLOW_COUNT",
        "PILEUP_COUNT",
        "FRAMING_STICKY",
        "CRC_STICKY",
        "ALIGN_STICKY",
        "UPSTREAM_STICKY",
    ]
    for kind in ("CALO_FRAMING", "CALO_ALIGN", "CALO_UPSTREAM"):
        names += [f"{kind}_COUNT[{p}]" for p in range(2)]
    for kind in ("TRACK_FRAMING", "TRACK_CRC", "TRACK_ALIGN"):
        names += [f"{kind}_COUNT[{t}]" for t in range(2)]
    seen = {name: result.final[ADDR[name]] for name in names}
    wanted = {name: expected.get(name.replace("[", "").replace("]", ""), 0) for name in names}
    assert seen == wanted


def plain_frames(scenario, result, skip=()):
    for b in range(scenario.crossings):
        if b not in skip:
            header = plain_header(scenario.bc(b), orbit_start=b == 0)
            assert frame_at(result, scenario.header(b)) == [header] + [0] * 13, f"crossing {b}"


def verdicts_in_run(scenario):
    """Crossings whose errors are recorded inside the run, in s + 14."""
    return sum(1 for b in range(scenario.last_frame) if scenario.start(b) + 14 < scenario.cycles)


# -----------------------------------------------------------------------------
# Clean stream
# -----------------------------------------------------------------------------
def test_clean_stream_and_status():
    scenario = Scenario(crossings=6)
    first = FIRST_START + 39 + 3
    scenario.stimulus.read(first + 1, ADDR["CROSSING_COUNT"])
    scenario.stimulus.read(first + 4, ADDR["CROSSING_COUNT"])
    result = scenario.run(watch=[STATUS])

    assert [cycle for cycle, _ in result.frames()] == [scenario.header(b) for b in range(6)]
    assert not any(result.out_valid[:first]) and all(result.out_valid[first:])
    plain_frames(scenario, result)
    counters(result, CROSSING_COUNT=6, NO_VERTEX_COUNT=6)

    status = result.registers[STATUS]
    assert status[MARKER] == 0 and status[MARKER + 1] == PENDING and status[FIRST_START - 1] == PENDING
    assert status[FIRST_START] == LOCKED | EPOCH and status[-1] == LOCKED | EPOCH
    assert result.apb[1:] == [(0, False), (1, False)]


def test_event_through_block():
    # One vertex track linked to one cluster in crossing 2, as worked out by hand
    scenario = Scenario(crossings=4)
    scenario.track_frames[0, 2] = track_frame_beats(2, [Track(True, 30, 20, 5, 10, 1, 7)])
    scenario.calo_frames[0, 2] = cluster_frame_beats(2, [Jet(True, 2, 0, 100)])
    result = scenario.run()

    header = 2 | 1 << 14 | 1 << 15 | 16 << 24 | 1 << 29 | 1 << 35 | 100 << 40
    neutral = 1 | 1 << 1 | 1 << 2 | 70 << 3 | 20 << 17 | 4 << 27 | 256 << 35 | 48 << 51
    charged = 1 | 1 << 2 | 30 << 3 | 20 << 17 | 5 << 27 | 10 << 35 | 1 << 45
    assert frame_at(result, scenario.header(2)) == [header, neutral, charged] + [0] * 11
    plain_frames(scenario, result, skip=[2])
    counters(result, CROSSING_COUNT=4, NO_VERTEX_COUNT=3)


# -----------------------------------------------------------------------------
# Framing and CRC errors
# -----------------------------------------------------------------------------
def calo_cases():
    good = cluster_frame_beats(3, [Jet(True, 1, 1, 9), Jet(True, 1, 2, 9)])
    cases = {f"run of {n}": (good[:n], n) for n in range(1, 7)}
    cases["run of 8"] = (good + [good[1]], 7)
    cases["run of 10"] = (good + [good[1]] * 3, 7)
    cases["not a prefix"] = (cluster_frame_beats(3, [Jet(True, 1, 1, 9), Jet(), Jet(True, 2, 2, 9)], jet_count=2), 7)
    cases["count above"] = (cluster_frame_beats(3, [Jet(True, 1, 1, 9)], jet_count=2), 7)
    cases["count below"] = (cluster_frame_beats(3, [Jet(True, 1, 1, 9), Jet(True, 1, 2, 9)], jet_count=1), 7)
    return cases


@pytest.mark.parametrize("name", list(calo_cases()))
def test_calo_framing(name):
    beats, shown = calo_cases()[name]
    scenario = Scenario(crossings=6)
    scenario.calo_frames[1, 3] = beats
    result = scenario.run()

    header = scenario.start(3) - 10
    framing = [event[:3] for event in result.events if event[1] == "calo_framing"]
    assert framing == [(header + shown + 2, "calo_framing", 1)]
    assert frame_at(result, scenario.header(3)) == [empty_header(3, calo_bad=0b10)] + [0] * 13
    plain_frames(scenario, result, skip=[3])
    counters(result, CROSSING_COUNT=6, EMPTY_COUNT=1, NO_VERTEX_COUNT=5, CALO_FRAMING_COUNT1=1, FRAMING_STICKY=0x2)


def track_cases():
    good = track_frame_beats(3, [Track(True, 5, 1, 1, 0, 0, 7)])
    wrong = list(good)
    wrong[5] = 0
    header_inside = list(good)
    header_inside[8] = good[0]
    dropped = good[:6] + [None] * 8
    going_on = good[:6] + [None] + good[7:]
    crc = track_frame_beats(3, [Track(True, 5, 1, 1, 0, 0, 7)], crc=good[13] & 0xFFFF ^ 0x8000)
    # (beats, framing errors as positions shown, CRC error)
    return {
        "wrong type": (wrong, [5], False),
        "header inside": (header_inside, [8], False),
        "early trailer": (good[:12] + [good[13], None], [12], False),
        "valid dropped": (dropped, [6], False),
        "dropped and going on": (going_on, [6, 7], False),
        "crc": (crc, [], True),
    }


@pytest.mark.parametrize("name", list(track_cases()))
def test_track_framing_and_crc(name):
    beats, positions, crc_error = track_cases()[name]
    scenario = Scenario(crossings=6)
    scenario.track_frames[1, 3] = beats
    result = scenario.run()

    header = scenario.start(3) - 20
    framing = [event[0] for event in result.events if event[1] == "track_framing"]
    assert framing == [header + position + 2 for position in positions]
    crc = [event[0] for event in result.events if event[1] == "crc"]
    assert crc == ([header + 13 + 2] if crc_error else [])
    assert frame_at(result, scenario.header(3)) == [empty_header(3, track_bad=0b10)] + [0] * 13
    plain_frames(scenario, result, skip=[3])
    expected = dict(CROSSING_COUNT=6, EMPTY_COUNT=1, NO_VERTEX_COUNT=5)
    if crc_error:
        expected.update(TRACK_CRC_COUNT1=1, CRC_STICKY=0x200)
    else:
        expected.update(TRACK_FRAMING_COUNT1=len(positions), FRAMING_STICKY=0x200)
    counters(result, **expected)


def test_crc_error_then_clean_frames():
    scenario = Scenario(crossings=8)
    good = scenario.track_frames[0, 1]
    scenario.track_frames[0, 1] = good[:13] + [good[13] ^ 1]
    result = scenario.run()
    assert frame_at(result, scenario.header(1)) == [empty_header(1, track_bad=0b01)] + [0] * 13
    plain_frames(scenario, result, skip=[1])
    counters(result, CROSSING_COUNT=8, EMPTY_COUNT=1, NO_VERTEX_COUNT=7, TRACK_CRC_COUNT0=1, CRC_STICKY=0x100)


@pytest.mark.parametrize("kind", ["calo", "track"])
def test_silent_input(kind):
    scenario = Scenario(crossings=5)
    frames = scenario.calo_frames if kind == "calo" else scenario.track_frames
    for b in range(scenario.last_frame):
        del frames[0, b]
    result = scenario.run()
    aligned = verdicts_in_run(scenario)
    for b in range(5):
        header = empty_header(b, orbit_start=b == 0, **{f"{kind}_bad": 0b01})
        assert frame_at(result, scenario.header(b)) == [header] + [0] * 13
    sticky = 0x1 if kind == "calo" else 0x100
    counters(result, CROSSING_COUNT=5, EMPTY_COUNT=5, ALIGN_STICKY=sticky, **{f"{kind.upper()}_ALIGN_COUNT0": aligned})


# -----------------------------------------------------------------------------
# Arrival windows
# -----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "kind,offset,outcome",
    [
        ("track", -44, "good"),
        ("track", -3, "good"),
        ("track", -45, "align"),
        ("track", -2, "align"),
        ("track", -1, "align"),
        ("track", 0, "align"),
        ("calo", -44, "good"),
        ("calo", 4, "good"),
        ("calo", -45, "align"),
        ("calo", 5, "align"),
        ("calo", 6, "align"),
    ],
)
def test_window_edges(kind, offset, outcome):
    # Input 1 of the kind sends every frame at the offset. A track frame just past
    # the edge passes both tag checks but is still open at the check, and a cluster
    # header just past the edge misses the first check.
    scenario = Scenario(crossings=6)
    if kind == "calo":
        scenario.calo_offset[1] = offset
    else:
        scenario.track_offset[1] = offset
    result = scenario.run()

    if outcome == "good":
        plain_frames(scenario, result)
        counters(result, CROSSING_COUNT=6, NO_VERTEX_COUNT=6)
        return
    for b in range(6):
        header = empty_header(b, orbit_start=b == 0, **{f"{kind}_bad": 0b10})
        assert frame_at(result, scenario.header(b)) == [header] + [0] * 13
    sticky = 0x2 if kind == "calo" else 0x200
    aligned = verdicts_in_run(scenario)
    counters(result, CROSSING_COUNT=6, EMPTY_COUNT=6, ALIGN_STICKY=sticky, **{f"{kind.upper()}_ALIGN_COUNT1": aligned})


# -----------------------------------------------------------------------------
# Upstream EMPTY and masks
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("masked", [False, True])
def test_upstream_empty(masked):
    scenario = Scenario(crossings=5)
    scenario.calo_frames[0, 2] = cluster_frame_beats(2, [Jet(True, 3, 3, 50)], empty=True)
    if masked:
        scenario.stimulus.write(10, ADDR["CALO_MASK"], 0x1)
    result = scenario.run()
    if masked:
        header = plain_header(2, calo_bad=0b01)
        counters(result, CROSSING_COUNT=5, NO_VERTEX_COUNT=5, CALO_UPSTREAM_COUNT0=1, UPSTREAM_STICKY=1)
    else:
        header = empty_header(2, calo_bad=0b01)
        counters(result, CROSSING_COUNT=5, EMPTY_COUNT=1, NO_VERTEX_COUNT=4, CALO_UPSTREAM_COUNT0=1, UPSTREAM_STICKY=1)
    assert frame_at(result, scenario.header(2)) == [header] + [0] * 13
    plain_frames(scenario, result, skip=[2])


def test_masked_inputs_with_errors():
    scenario = Scenario(crossings=8)
    scenario.stimulus.write(10, ADDR["CALO_MASK"], 0b10)
    scenario.stimulus.write(15, ADDR["TRACK_MASK"], 0b01)

    # Calorimeter 1 cut short in crossing 2, track 0 bad CRC in 3 and silent in 5
    scenario.calo_frames[1, 2] = scenario.calo_frames[1, 2][:4]
    good = scenario.track_frames[0, 3]
    scenario.track_frames[0, 3] = good[:13] + [good[13] ^ 0x10]
    del scenario.track_frames[0, 5]

    # Masked inputs carry a jet and a vertex track in 4, the unmasked jet in 6 is kept
    scenario.calo_frames[1, 4] = cluster_frame_beats(4, [Jet(True, 2, 2, 100)])
    scenario.track_frames[0, 4] = track_frame_beats(4, [Track(True, 40, 20, 20, 0, 0, 7)])
    scenario.calo_frames[0, 6] = cluster_frame_beats(6, [Jet(True, 1, 1, 50)])
    result = scenario.run()

    assert frame_at(result, scenario.header(2))[0] == plain_header(2, calo_bad=0b10)
    assert frame_at(result, scenario.header(3))[0] == plain_header(3, track_bad=0b01)
    assert frame_at(result, scenario.header(5))[0] == plain_header(5, track_bad=0b01)
    neutral = 1 | 1 << 1 | 1 << 2 | 50 << 3 | 12 << 17 | 12 << 27 | 256 << 35 | 48 << 51
    header = 6 | 1 << 14 | 1 << 35 | 50 << 40
    assert frame_at(result, scenario.header(6)) == [header, neutral] + [0] * 12
    plain_frames(scenario, result, skip=[2, 3, 5, 6])
    counters(
        result,
        CROSSING_COUNT=8,
        NO_VERTEX_COUNT=8,
        CALO_FRAMING_COUNT1=1,
        FRAMING_STICKY=0x2,
        TRACK_CRC_COUNT0=1,
        CRC_STICKY=0x100,
        TRACK_ALIGN_COUNT0=1,
        ALIGN_STICKY=0x100,
    )


# -----------------------------------------------------------------------------
# Orbit errors
# -----------------------------------------------------------------------------
def test_orbit_errors_and_orbits():
    scenario = Scenario(crossings=18, orbit=8)
    orbit = 8 * CROSSING
    for k in range(1, 4):
        scenario.stimulus.marker(MARKER + k * orbit)
    off_phase = MARKER + 5 * CROSSING
    while_pending = MARKER + orbit + CROSSING
    while_locking = MARKER + 10
    for marker in (off_phase, while_pending, while_locking):
        scenario.stimulus.marker(marker)
    result = scenario.run(watch=[STATUS, ADDR["ORBIT_ERROR_COUNT"]])

    count = result.registers[ADDR["ORBIT_ERROR_COUNT"]]
    assert [event[0] for event in result.events if event[1] == "orbit"] == [
        while_locking + 2,
        off_phase + 2,
        while_pending + 2,
    ]
    assert count[off_phase + 2] == 1 and count[off_phase + 3] == 2
    for b in range(18):
        epoch = 1 if b < 8 or b >= 16 else 0
        header = plain_header(b % 8, epoch=epoch, orbit_start=b % 8 == 0)
        assert frame_at(result, scenario.header(b))[0] == header, f"crossing {b}"

    status = result.registers[STATUS]
    apply_start = scenario.start(8)
    assert status[MARKER + orbit] == LOCKED | EPOCH
    assert status[MARKER + orbit + 1] == LOCKED | PENDING | EPOCH
    assert status[apply_start - 1] == LOCKED | PENDING | EPOCH and status[apply_start] == LOCKED
    counters(result, CROSSING_COUNT=18, NO_VERTEX_COUNT=18, ORBIT_ERROR_COUNT=3)


# -----------------------------------------------------------------------------
# Meeting requests
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("lead,after,final", [(2, 1, 4), (1, 0, 3), (0, 3, 3)])
def test_counter_clear_meets_increment(lead, after, final):
    # The clear acts in the cycle after its write, against the count in header(2)
    scenario = Scenario(crossings=6)
    scenario.calo_frames[0, 1] = scenario.calo_frames[0, 1][:2]
    clear_write = scenario.header(2) - lead
    scenario.stimulus.write(clear_write, ADDR["CONTROL"], 0x2)
    result = scenario.run(watch=[ADDR["CROSSING_COUNT"]])
    crossing_count = result.registers[ADDR["CROSSING_COUNT"]]
    assert crossing_count[scenario.header(2) + 1] == after
    assert result.final[ADDR["CROSSING_COUNT"]] == final
    assert result.final[ADDR["CALO_FRAMING_COUNT[0]"]] == 0
    assert result.final[ADDR["FRAMING_STICKY"]] == 0x1


@pytest.mark.parametrize("lag,final", [(-1, 0x1), (0, 0x1), (1, 0x0)])
def test_sticky_set_meets_clear(lag, final):
    # Run of 3 on calorimeter 0: low in s - 7, recorded in s - 5
    scenario = Scenario(crossings=5)
    scenario.calo_frames[0, 2] = scenario.calo_frames[0, 2][:3]
    recorded = scenario.start(2) - 5
    scenario.stimulus.write(recorded + lag, ADDR["FRAMING_STICKY"], 0x101)
    result = scenario.run(watch=[ADDR["FRAMING_STICKY"]])
    sticky = result.registers[ADDR["FRAMING_STICKY"]]
    assert sticky[recorded] == 0 and sticky[recorded + 2] == final
    assert result.final[ADDR["FRAMING_STICKY"]] == final
    assert result.final[ADDR["CALO_FRAMING_COUNT[0]"]] == 1


def test_read_returns_value_of_first_access_cycle():
    scenario = Scenario(crossings=3)
    header = scenario.header(0)
    reads = [scenario.stimulus.read(header + lag, ADDR["CROSSING_COUNT"]) for lag in (0, 3, 6)]
    bad = scenario.stimulus.write(header + 9, ADDR["DR2_MIN"], 0)
    status = scenario.stimulus.write(header + 12, STATUS, 0)
    unmapped = scenario.stimulus.read(header + 15, 0x090)
    result = scenario.run()
    assert [result.apb[index] for index in reads] == [(0, False), (1, False), (1, False)]
    assert result.apb[bad] == (None, True) and result.apb[status] == (None, True)
    assert result.apb[unmapped] == (0, True)


# -----------------------------------------------------------------------------
# Saturation
# -----------------------------------------------------------------------------
def test_counters_saturate_from_preload():
    block = Block(2, 2)
    block.registers.set_value(ADDR["CALO_FRAMING_COUNT[0]"], 0xFFFE)
    block.registers.set_value(ADDR["TRACK_CRC_COUNT[1]"], 0xFFFF)
    block.registers.set_value(ADDR["ORBIT_ERROR_COUNT"], 0xFFFE)
    block.registers.set_value(ADDR["PILEUP_COUNT"], 0xFFFFFFFE)
    scenario = Scenario(crossings=5)
    for b in (1, 2):
        scenario.calo_frames[0, b] = scenario.calo_frames[0, b][:2]
    good = scenario.track_frames[1, 1]
    scenario.track_frames[1, 1] = good[:13] + [good[13] ^ 4]
    for b in (2, 3):
        pileup = [Track(True, 10, 0, 0, 0, 0, 7), Track(True, 5, 0, 0, 400, 0, 7)]
        scenario.track_frames[0, b] = track_frame_beats(b, pileup)
    for marker in (MARKER + 5 * CROSSING, MARKER + 6 * CROSSING):
        scenario.stimulus.marker(marker)
    result = scenario.run(block=block)
    assert result.final[ADDR["CALO_FRAMING_COUNT[0]"]] == 0xFFFF
    assert result.final[ADDR["TRACK_CRC_COUNT[1]"]] == 0xFFFF
    assert result.final[ADDR["ORBIT_ERROR_COUNT"]] == 0xFFFF
    assert result.final[ADDR["PILEUP_COUNT"]] == 0xFFFFFFFF


def test_track_framing_count_saturates():
    # A lone non-header beat after every low cycle is one framing error
    errors = 0x10000 + 3
    stimulus = Stimulus(1, 1, 2 * errors + 4)
    for n in range(errors):
        stimulus.track(0, 2 * n + 1, [0x8000000000000000])
    result = Block(1, 1).run(stimulus)
    assert result.final[ADDR["TRACK_FRAMING_COUNT[0]"]] == 0xFFFF
    assert result.final[ADDR["FRAMING_STICKY"]] == 0x100


# -----------------------------------------------------------------------------
# Resync and drain
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("lag", [0, 3])
def test_resync_with_crossings_in_flight(lag):
    scenario = Scenario(crossings=10)
    t = scenario.start(5) + lag
    scenario.stimulus.write(t, ADDR["CONTROL"], 0x1)
    scenario.stimulus.marker(t + 40)
    result = scenario.run(watch=[STATUS])

    assert [cycle for cycle, _ in result.frames()] == [scenario.header(b) for b in range(6)]
    plain_frames(Scenario(crossings=6), result)
    status = result.registers[STATUS]
    assert status[t] == LOCKED | EPOCH and status[t + 1] == DRAINING | EPOCH
    assert status[t + 80] == DRAINING | EPOCH and status[t + 81] == EPOCH
    counters(result, CROSSING_COUNT=6, NO_VERTEX_COUNT=6)


def test_drain_flush_and_relock():
    # Resync while unlocked in 100: drain to 180, flush in 181, lock on the marker in 181
    t = 100
    stimulus = Stimulus(2, 2, t + 138)
    stimulus.write(t, ADDR["CONTROL"], 0x1)
    stimulus.marker(t + 50)
    stimulus.marker(t + 81)
    stimulus.track(0, t + 60, track_frame_beats(0, []))
    stimulus.calo(0, t + 80, cluster_frame_beats(0, []))
    stimulus.calo(1, t + 81, cluster_frame_beats(0, []))
    result = Block(2, 2).run(stimulus)

    start = t + 82
    header = empty_header(0, calo_bad=0b01, track_bad=0b11, orbit_start=True)
    assert frame_at(result, start + 42) == [header] + [0] * 13
    assert [cycle for cycle, _ in result.frames()] == [start + 42]
    final = result.final
    assert [final[ADDR[f"CALO_ALIGN_COUNT[{p}]"]] for p in range(2)] == [3, 2]
    assert [final[ADDR[f"TRACK_ALIGN_COUNT[{t}]"]] for t in range(2)] == [3, 3]
    assert final[ADDR["ORBIT_ERROR_COUNT"]] == 0 and final[ADDR["EMPTY_COUNT"]] == 1


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
def relock_after_reset(reset):
    """Stream A up to a reset in cycle reset, stream B locked by a marker after it."""
    before = Scenario(crossings=8)
    cycles = reset + 40 + 51 + CROSSING * 5 + 42 + CROSSING
    stimulus = Stimulus(2, 2, cycles)
    before.stimulus = stimulus
    before.cycles = cycles
    stimulus.write(5, ADDR["ALIGN_DELAY"], 50)
    stimulus.marker(MARKER)
    stimulus.reset(reset, reset)
    for key in list(before.calo_frames):
        if before.start(key[1]) - 10 >= reset + 20:
            del before.calo_frames[key]
    for key in list(before.track_frames):
        if before.start(key[1]) - 20 >= reset + 20:
            del before.track_frames[key]
    before.place()

    marker = reset + 40
    stimulus.write(reset + 10, ADDR["ALIGN_DELAY"], 50)
    stimulus.marker(marker)
    first = marker + 51
    for b in range(12):
        for p in range(2):
            stimulus.calo(p, first + CROSSING * b - 10, cluster_frame_beats(b, []))
        for t in range(2):
            stimulus.track(t, first + CROSSING * b - 20, track_frame_beats(b, []))
    return stimulus, first


@pytest.mark.parametrize("position", range(14))
def test_reset_mid_frames(position):
    # The reset lands on every beat position of a track frame and of a cluster frame
    reset = FIRST_START + 4 * CROSSING - 20 + position
    stimulus, first = relock_after_reset(reset)
    result = Block(2, 2).run(stimulus)

    headers = [cycle for cycle, _ in result.frames()]
    before = [FIRST_START + CROSSING * b + 42 for b in range(8) if FIRST_START + CROSSING * b + 42 + 13 < reset]
    after = [first + CROSSING * b + 42 for b in range(6)]
    assert headers == before + after
    assert not any(result.out_valid[reset : after[0]])
    for b, cycle in enumerate(after):
        assert frame_at(result, cycle) == [plain_header(b, orbit_start=b == 0)] + [0] * 13
    framing = [event for event in result.events if event[1].endswith("framing")]
    aligned = [event for event in result.events if event[1].endswith("align") and event[0] > reset]
    assert framing == [] and aligned == []
    final = result.final
    assert final[ADDR["CROSSING_COUNT"]] == 6 and final[ADDR["FRAMING_STICKY"]] == 0
    assert final[ADDR["ALIGN_STICKY"]] == 0 and final[ADDR["EMPTY_COUNT"]] == 0


def test_access_during_reset_is_refused_by_the_model():
    stimulus = Stimulus(1, 1, 20)
    stimulus.reset(5, 6)
    stimulus.read(8, ADDR["ID"])
    with pytest.raises(ValueError):
        Block(1, 1).run(stimulus)
    stimulus.accesses.clear()
    stimulus.read(9, ADDR["ID"])
    assert Block(1, 1).run(stimulus).apb == [(0x504A5046, False)]


@pytest.mark.parametrize("size", [(1, 1), (4, 4)])
def test_other_sizes(size):
    scenario = Scenario(*size, crossings=5)
    del scenario.track_frames[size[1] - 1, 2]
    result = scenario.run()
    headers = [cycle for cycle, _ in result.frames()]
    assert headers == [scenario.start(b) + 39 + (2 if size[0] == 1 else 6) for b in range(5)]
    track_bad = 1 << (size[1] - 1)
    assert frame_at(result, headers[2]) == [empty_header(2, track_bad=track_bad)] + [0] * 13
    assert result.final[ADDR["EMPTY_COUNT"]] == 1 and result.final[ADDR["NO_VERTEX_COUNT"]] == 4
    assert result.final[ADDR[f"TRACK_ALIGN_COUNT[{size[1] - 1}]"]] == 1
