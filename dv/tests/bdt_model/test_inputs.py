# =============================================================================
# test_inputs.py : framing, elastic buffers, arrival window and verdict
# =============================================================================
from pjt_bdt_model import Classifier
from stimulus import ADDR, CROSSING, Stimulus, stream

DELAY = 60
MARKER = 100
S0 = MARKER + 1 + DELAY
CROSSINGS = 12


def jets_of(b, p):
    return [(p + 1, b % 18, 40 + b, b & 1, p)]


def base(inputs=2, skew=(0,), cycles=None, mask=0):
    # The record ends after the beat of the last crossing checked; later frames keep its inputs good
    stim = Stimulus(inputs, cycles or S0 + CROSSING * (CROSSINGS - 1) + 4 + 39 + 1)
    stim.write(ADDR["ALIGN_DELAY"], DELAY)
    if mask:
        stim.write(ADDR["INPUT_MASK"], mask)
    stim.marker_at(MARKER)
    stream(stim, S0, CROSSINGS + 4, jets_of, skew=skew)
    return stim


def run(stim, inputs=2):
    result = Classifier(inputs, 1).run(stim.record())
    beats = {data & 0xFFF: (cycle, data) for cycle, data in result.beats}
    return result, beats


def field(data, low, width):
    return (data >> low) & ((1 << width) - 1)


def events(result, kind, index=None):
    return [cycle for cycle, name, which in result.events if name == kind and which == index]


def reframe(stim, p, b, **frame):
    start = S0 + CROSSING * b - 2
    stim.in_valid[start:start + 8, p] = 0
    stim.in_data[start:start + 8, p] = 0
    if frame.pop("drop", False):
        return start
    stim.frame(p, start, frame.pop("bc", b), jets_of(b, p), **frame)
    return start


# -----------------------------------------------------------------------------
# Clean stream
# -----------------------------------------------------------------------------
def test_clean_stream():
    result, beats = run(base(skew=(0, 48)))
    assert len(result.beats) == CROSSINGS
    for b in range(CROSSINGS):
        cycle, data = beats[b]
        assert cycle == S0 + CROSSING * b + 4 + 39
        assert field(data, 12, 1) == 0 and field(data, 16, 8) == 0
        assert field(data, 13, 1) == 1
        assert field(data, 14, 1) == int(b == 0)
        assert field(data, 15, 1) == 1
    assert result.registers[ADDR["CROSSING_COUNT"]] == CROSSINGS
    assert result.registers[ADDR["ALIGN_COUNT"]] == 0
    assert result.crossings[3].jets[1][0] == (1 | 2 << 1 | 3 << 5 | 43 << 10 | 1 << 23 | 1 << 24)


# -----------------------------------------------------------------------------
# Framing errors
# -----------------------------------------------------------------------------
def framing_case(**frame):
    stim = base()
    start = reframe(stim, 1, 3, **frame)
    result, beats = run(stim)
    return result, beats, start


def check_bad_frame(result, beats, shown):
    assert events(result, "framing", 1) == [shown + 2]
    assert result.registers[ADDR["FRAMING_COUNT"] + 4] == 1
    assert result.registers[ADDR["FRAMING_STICKY"]] == 2
    assert result.registers[ADDR["ALIGN_COUNT"] + 4] == 0
    data = beats[3][1]
    assert field(data, 12, 1) == 1 and field(data, 16, 8) == 2
    assert field(beats[2][1], 12, 1) == 0 and field(beats[4][1], 12, 1) == 0


def test_short_run():
    result, beats, start = framing_case(length=6)
    check_bad_frame(result, beats, start + 6)


def test_long_run_counted_once():
    result, beats, start = framing_case(length=8)
    check_bad_frame(result, beats, start + 7)


def test_broken_prefix():
    result, beats, start = framing_case(valid_bits=[1, 0, 1, 0, 0, 0], jet_count=2)
    check_bad_frame(result, beats, start + 7)


def test_jet_count_mismatch():
    result, beats, start = framing_case(jet_count=2)
    check_bad_frame(result, beats, start + 7)


def test_merged_runs_one_error():
    stim = base()
    start = S0 + CROSSING * 3 - 2
    stim.in_valid[start:start + 14 + 7, 1] = 1
    result, beats = run(stim)
    assert len(events(result, "framing", 1)) == 1
    assert field(beats[3][1], 16, 8) == 2 and field(beats[4][1], 16, 8) == 2


def test_upstream_empty():
    stim = base()
    reframe(stim, 1, 3, empty=True)
    result, beats = run(stim)
    assert events(result, "upstream", 1) == [S0 + CROSSING * 3 + 8]
    assert result.registers[ADDR["UPSTREAM_COUNT"] + 4] == 1
    assert result.registers[ADDR["UPSTREAM_STICKY"]] == 2
    assert field(beats[3][1], 12, 1) == 1


def test_run_cut_by_reset_is_ignored():
    stim = base()
    stim.in_valid[0:12, 0] = 1
    stim.in_valid[14:19, 1] = 1
    result, _ = run(stim)
    assert events(result, "framing", 0) == []
    assert events(result, "framing", 1) == [19 + 2]


# -----------------------------------------------------------------------------
# Alignment and arrival window
# -----------------------------------------------------------------------------
def test_window_edges():
    for skew, mask in ((48, 0), (49, 2)):
        result, _ = run(base(skew=(0, skew)))
        checked = [x for x in result.crossings if x.verdict]
        assert len(checked) >= CROSSINGS
        assert all(x.align_mask == mask for x in checked), skew
        assert result.registers[ADDR["ALIGN_COUNT"] + 4] == (len(checked) if mask else 0)
        assert result.registers[ADDR["ALIGN_COUNT"]] == 0


def test_late_header():
    stim = base()
    start = S0 + CROSSING * 3 - 2
    stim.in_valid[start:start + 8, 1] = 0
    stim.frame(1, start + 1, 3, jets_of(3, 1))
    result, beats = run(stim)
    assert events(result, "align", 1) == [S0 + CROSSING * 3 + 8]
    assert field(beats[3][1], 12, 1) == 1


def test_missing_and_wrong_bc():
    for frame in ({"drop": True}, {"bc": 7}):
        stim = base()
        reframe(stim, 1, 3, **frame)
        result, beats = run(stim)
        assert events(result, "align", 1) == [S0 + CROSSING * 3 + 8]
        assert result.registers[ADDR["ALIGN_STICKY"]] == 2
        assert field(beats[3][1], 16, 8) == 2


def test_masked_bad_input():
    stim = base(mask=2)
    reframe(stim, 1, 3, length=6)
    result, beats = run(stim)
    data = beats[3][1]
    assert field(data, 12, 1) == 0 and field(data, 16, 8) == 2 and field(data, 24, 8) == 2
    assert result.registers[ADDR["FRAMING_COUNT"] + 4] == 1
    assert all(jet == 0 for crossing in result.crossings for jet in crossing.jets[1])


def test_silent_input_after_frames_is_never_read_twice():
    stim = base()
    for b in range(6, CROSSINGS + 4):
        reframe(stim, 1, b, drop=True)
    result, beats = run(stim)
    assert [field(beats[b][1], 16, 8) for b in range(CROSSINGS)] == [0] * 6 + [2] * 6
