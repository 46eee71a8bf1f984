# =============================================================================
# test_block.py : receivers, timer, registers and frames over traces
# =============================================================================
import time

import numpy as np

from pjt_model import Block, Trace, encode_frame, run_model
from stimulus import build_trace

SECTORS = 18
START = 400
ADDR_CONTROL = 0x010
ADDR_STATUS = 0x018
ADDR_LINK_MASK = 0x020
ADDR_SEED_THRESHOLD = 0x024
ADDR_CRC_STICKY = 0x030
ADDR_ALIGN_STICKY = 0x034
ADDR_INCOMPLETE_STICKY = 0x038
ADDR_CROSSING_COUNT = 0x040
ADDR_EMPTY_COUNT = 0x044
ADDR_ORBIT_ERROR_COUNT = 0x048
ADDR_MAC_OP_COUNT = 0x04C


def jet_map(eta, phi, value):
    region = np.zeros((2, 14, SECTORS), dtype=np.int64)
    region[0, eta, phi] = value
    return region


def headers(result):
    return {beats[0] & 0xFFF: (cycle, beats) for cycle, beats in result.frames}


def by_start(result):
    return {x.start: x for x in result.crossings}


# -----------------------------------------------------------------------------
# Receivers
# -----------------------------------------------------------------------------
def test_hunting_acquires_within_210_cycles():
    block = Block(False)
    stream = []
    for b in range(40):
        stream.extend(encode_frame(b, [b % 7] * 14, [3] * 14))
    synced = {}
    for cycle in range(300):
        # link l starts its stream l words into a frame
        valid = [True] * SECTORS
        data = [stream[cycle + (l % 14)] for l in range(SECTORS)]
        block.receive(cycle, valid, data)
        for l in range(SECTORS):
            if block.in_sync[l] and l not in synced:
                synced[l] = cycle + 1
    assert sorted(synced) == list(range(SECTORS))
    assert max(synced.values()) <= 210
    # phase 1 is the worst case: 13 failed attempts of 15 cycles and one good candidate
    assert synced[1] == 13 * 15 + 14
    assert synced[0] == 14
    for l in range(SECTORS):
        for slot in range(4):
            if block.tag_valid[slot][l]:
                assert block.tag[slot][l] % 4 == slot


def test_clean_run_latency_and_counts():
    n = 40
    maps = {b: jet_map(3 + b % 8, b % 18, 30 + b) for b in range(n)}
    trace = build_trace(START + 14 * n + 60, START, delay=5, maps=maps)
    for tag_build, header in ((False, 28), (True, 52)):
        result = run_model(trace, tag_build)
        crossings = result.crossings
        assert crossings[0].start == START
        assert all(b.start - a.start == 14 for a, b in zip(crossings, crossings[1:]))
        frames = headers(result)
        for b in range(n):
            cycle, beats = frames[b]
            assert cycle == START + 14 * b + header
            assert beats[0] >> 12 & 1 == 0
            assert beats[0] >> 52 & 7 == 1
            assert beats[1] & 1 and (beats[1] >> 1) & 15 == 3 + b % 8 and (beats[1] >> 5) & 31 == b % 18
            assert (beats[1] >> 10) & 0x1FFF == 30 + b
            assert (beats[0] >> 14) & 1 == int(tag_build)
        assert frames[0][1][0] >> 13 & 1 and frames[0][1][0] >> 15 & 1
        registers = result.registers
        assert registers[ADDR_CROSSING_COUNT] == len(result.frames)
        assert registers[ADDR_EMPTY_COUNT] == 0
        assert registers[ADDR_ORBIT_ERROR_COUNT] == 0
        assert registers[ADDR_MAC_OP_COUNT] == (3184 * len(result.frames) if tag_build else 0)
        assert registers[ADDR_STATUS] == 0x11


def test_marker_sets_first_start():
    trace = build_trace(700, START, delay=37)
    result = run_model(trace, False)
    marker = int(np.flatnonzero(trace.marker)[0])
    assert result.crossings[0].start == marker + 1 + 37 == START


def test_crc_failure_then_clean():
    n = 30
    trace = build_trace(START + 14 * n + 60, START, corrupt=[(10, 3)])
    result = run_model(trace, False)
    frames = headers(result)
    assert frames[10][1][0] >> 12 & 1
    assert frames[10][1][0] >> 16 & 0x3FFFF == 1 << 3
    assert frames[10][1][1:] == [0] * 6
    assert all(frames[b][1][0] >> 12 & 1 == 0 for b in range(n) if b != 10)
    registers = result.registers
    assert registers[0x100 + 4 * 3] == 1
    assert registers[ADDR_CRC_STICKY] == 1 << 3
    assert registers[0x180 + 4 * 3] == 0
    assert registers[ADDR_EMPTY_COUNT] == 1


def test_masked_bad_link_keeps_frame():
    n = 20
    writes = [(20, ADDR_LINK_MASK, 1 << 7, 0xF)]
    maps = {b: jet_map(5, 7, 90) + jet_map(6, 12, 40) for b in range(n)}
    trace = build_trace(START + 14 * n + 60, START, maps=maps, corrupt=[(4, 7)], writes=writes)
    frames = headers(run_model(trace, False))
    header = frames[4][1][0]
    assert header >> 12 & 1 == 0
    assert header >> 16 & 0x3FFFF == 1 << 7
    assert header >> 34 & 0x3FFFF == 1 << 7
    # the masked link reads as zero, so only the second jet is left
    assert header >> 52 & 7 == 1
    assert (frames[4][1][1] >> 1) & 15 == 6


def test_two_mismatches_hunt_and_recover():
    n = 60
    trace = build_trace(START + 14 * n + 60, START, corrupt=[(10, 2), (11, 2)])
    result = run_model(trace, False)
    frames = headers(result)
    bad = [b for b in range(n) if frames[b][1][0] >> 12 & 1]
    assert bad[:2] == [10, 11]
    assert max(bad) <= 11 + 16
    assert all(b in bad for b in range(10, 13))
    registers = result.registers
    assert registers[0x100 + 8] == 2
    assert registers[0x180 + 8] == len(bad) - 2
    assert registers[ADDR_ALIGN_STICKY] == 1 << 2


def test_lost_word():
    n = 20
    trace = build_trace(START + 14 * n + 60, START)
    word0 = START - 2 + 14 * 6
    trace.link_valid[word0 + 13, 4] = False
    trace.link_valid[word0 + 14 * 3, 5] = False
    result = run_model(trace, False)
    frames = headers(result)
    assert frames[6][1][0] >> 16 & 0x3FFFF == 1 << 4
    assert frames[9][1][0] >> 16 & 0x3FFFF == 1 << 5
    registers = result.registers
    assert registers[0x200 + 16] == 1 and registers[0x200 + 20] == 1
    assert registers[0x180 + 16] == 0 and registers[0x180 + 20] == 1
    assert registers[ADDR_INCOMPLETE_STICKY] == 3 << 4


# -----------------------------------------------------------------------------
# Orbits
# -----------------------------------------------------------------------------
def test_orbit_acceptance():
    orbit = 8
    n = 40
    trace = build_trace(START + 14 * n + 60, START, orbit=orbit)
    result = run_model(trace, False)
    starts = [x.start for x in result.crossings if x.orbit_start]
    assert starts == [START + 14 * orbit * k for k in range(len(starts))]
    assert len(starts) >= 4
    assert all(x.bc == (x.start - START) // 14 % orbit for x in result.crossings)
    assert result.registers[ADDR_ORBIT_ERROR_COUNT] == 0
    assert all(beats[0] >> 12 & 1 == 0 for _, beats in result.frames)
    epochs = [x.epoch for x in result.crossings if x.orbit_start]
    assert epochs == [(k + 1) % 2 for k in range(len(epochs))]


def test_rejected_markers():
    cycles = START + 14 * 200
    first = START - 1
    cases = {
        "101 crossings": first + 14 * 101,
        "6 crossings": first + 14 * 4,
        "off phase": first + 14 * 100 + 3,
    }
    for name, marker in cases.items():
        trace = build_trace(cycles, START, markers=[first, marker])
        result = run_model(trace, False)
        assert result.registers[ADDR_ORBIT_ERROR_COUNT] == 1, name
        assert [x.start for x in result.crossings if x.orbit_start] == [START], name
    trace = build_trace(cycles, START, orbit=100, markers=[first, first + 14 * 100])
    result = run_model(trace, False)
    assert result.registers[ADDR_ORBIT_ERROR_COUNT] == 0
    assert [x.start for x in result.crossings if x.orbit_start] == [START, START + 1400]
    # a second marker while one is pending
    trace = build_trace(cycles, START, delay=40, markers=[START - 41, START - 41 + 14 * 8, START - 41 + 14 * 8 + 28])
    result = run_model(trace, False)
    assert result.registers[ADDR_ORBIT_ERROR_COUNT] == 1


def test_resync_timing():
    cycles = START + 14 * 40
    resync = START + 14 * 10 + 5
    writes = [(resync, ADDR_CONTROL, 1, 1)]
    markers = [START - 1, resync, resync + 40, resync + 80, resync + 81, resync + 85]
    trace = build_trace(cycles, START, markers=markers, writes=writes)
    result = run_model(trace, False)
    starts = [x.start for x in result.crossings]
    before = [s for s in starts if s <= resync]
    after = [s for s in starts if s > resync]
    assert before[-1] == START + 14 * 10
    assert after[0] == resync + 82
    assert [x.bc for x in result.crossings if x.start > resync][:3] == [0, 1, 2]
    # markers at resync + 85 while the new lock is pending; resync and the drain drop the others
    assert result.registers[ADDR_ORBIT_ERROR_COUNT] == 1
    assert len(result.frames) == len([s for s in starts if s + 34 < cycles])


def test_resync_drops_pending_marker():
    cycles = START + 14 * 40
    marker = START - 1 + 14 * 8 - 30
    resync = marker + 10
    writes = [(resync, ADDR_CONTROL, 1, 1)]
    trace = build_trace(cycles, START, delay=30, markers=[START - 31, marker], writes=writes)
    result = run_model(trace, False)
    assert all(x.start <= resync for x in result.crossings)
    assert [x.orbit_start for x in result.crossings].count(True) == 1
    assert result.registers[ADDR_STATUS] & 3 == 0


# -----------------------------------------------------------------------------
# Shadows and counters
# -----------------------------------------------------------------------------
def test_shadow_apply_boundary():
    orbit = 8
    second = START + 14 * orbit
    n = 30
    maps = {b: jet_map(4, 4, 20) for b in range(n)}
    for at, included in ((second - 1, True), (second, False)):
        writes = [(at, ADDR_SEED_THRESHOLD, 30, 0xF)]
        trace = build_trace(START + 14 * n + 60, START, orbit=orbit, maps=maps, writes=writes)
        result = run_model(trace, False)
        crossing = by_start(result)[second]
        assert crossing.orbit_start
        assert crossing.bank.seed_threshold == (30 if included else 16)
        assert (len(crossing.jets) == 0) == included
        assert by_start(result)[second - 14].bank.seed_threshold == 16


def test_apply_hold_keeps_epoch():
    orbit = 8
    second = START + 14 * orbit
    writes = [(50, ADDR_CONTROL, 4, 1), (60, ADDR_SEED_THRESHOLD, 40, 0xF)]
    trace = build_trace(START + 14 * 30, START, orbit=orbit, writes=writes)
    result = run_model(trace, False)
    crossing = by_start(result)[START]
    assert crossing.epoch == 0 and crossing.bank.seed_threshold == 16
    assert by_start(result)[second].epoch == 0
    assert result.registers[ADDR_CONTROL] == 4


def test_counter_clear_wins():
    n = 10
    trace = build_trace(START + 14 * n + 60, START)
    header = START + 28 + 14 * 5
    trace.reg_writes.append((header, ADDR_CONTROL, 2, 1))
    result = run_model(trace, False)
    emitted = [c for c, _ in result.frames if c > header]
    assert result.registers[ADDR_CROSSING_COUNT] == len(emitted)


def test_sticky_set_wins_over_clear():
    n = 20
    trace = build_trace(START + 14 * n + 60, START, corrupt=[(6, 9)])
    result = run_model(trace, False)
    events = [c for c, kind, link in recorded_events(trace) if kind == "crc"]
    assert len(events) == 1
    for at, expected in ((events[0], 1 << 9), (events[0] + 1, 0), (events[0] - 1, 1 << 9)):
        trace.reg_writes = [(at, ADDR_CRC_STICKY, 0x3FFFF, 0xF)]
        assert run_model(trace, False).registers[ADDR_CRC_STICKY] == expected
    assert result.registers[ADDR_CRC_STICKY] == 1 << 9


def recorded_events(trace):
    block = Block(False)
    block.run(trace)
    return block.events


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
def test_reset_mid_traffic():
    n = 60
    trace = build_trace(START + 14 * n + 60, START)
    low = START + 14 * 20 + 6
    trace.rst_n[low:low + 3] = False
    trace.marker[low + 100] = True
    result = run_model(trace, False)
    assert all(x.start < low or x.start >= low + 101 for x in result.crossings)
    assert all(c + 6 < low or c > low + 100 for c, _ in result.frames)
    after = [beats for c, beats in result.frames if c > low]
    # the relock is at bunch counter 0 while the links carry other counters, so every frame is empty
    assert after and all(beats[0] >> 12 & 1 for beats in after)
    assert result.crossings[-1].epoch == 1


def test_speed_2000_crossings():
    n = 2000
    rng = np.random.default_rng(7)
    maps = {b: rng.integers(0, 30, (2, 14, SECTORS)) for b in range(n)}
    trace = build_trace(START + 14 * n + 80, START, maps=maps, orbit=4000)
    begin = time.time()
    result = run_model(trace, True)
    assert time.time() - begin < 20
    assert len(result.frames) >= n


# -----------------------------------------------------------------------------
# Tagger parameters per epoch
# -----------------------------------------------------------------------------
def weight_writes(cycle, weights):
    raw = [int(w) & 0xFF for w in weights]
    return [
        (cycle + word, 0x400 + 4 * word, raw[4 * word] | raw[4 * word + 1] << 8 | raw[4 * word + 2] << 16 | raw[4 * word + 3] << 24, 0xF)
        for word in range(55)
    ]


def test_tag_weights_follow_apply():
    from pjt_model import cluster, network_score, patches

    orbit = 8
    n = 24
    rng = np.random.default_rng(11)
    first = rng.integers(-20, 20, 220)
    second = rng.integers(-20, 20, 220)
    first[216:] = np.abs(first[216:])
    second[216:] = np.abs(second[216:])
    maps = {}
    for b in range(n):
        maps[b] = rng.integers(0, 16, (2, 14, SECTORS)) * (rng.random((2, 14, SECTORS)) < 0.3)
        maps[b] += jet_map(2 + b % 9, (5 * b) % 18, 90) + jet_map(9, (5 * b + 9) % 18, 70)
    writes = weight_writes(20, first) + [(90, 0x02C, 5 | 9 << 8 | 4 << 16, 0xF), (95, 0x300 + 32, 0xFFF0, 0xF)]
    # second weight set written during the first orbit, used from the second apply on
    writes += weight_writes(START + 20, second)
    trace = build_trace(START + 14 * n + 80, START, orbit=orbit, maps=maps, writes=writes)
    result = run_model(trace, True)
    frames = {cycle - 52: beats for cycle, beats in result.frames}
    scores = [beats[1] >> 24 for beats in frames.values()]
    assert len(set(scores)) > 3
    biases = [0] * 8 + [-16]
    for crossing in result.crossings[: 2 * orbit]:
        weights = first if crossing.start < START + 14 * orbit else second
        region = maps[(crossing.start - START) // 14]
        jets = cluster(region[0][None], region[1][None], [16], [64])
        patch = patches(jets["ecal"], jets["hcal"], jets["eta"][:, :4], jets["phi"][:, :4])[0]
        beats = frames[crossing.start]
        for j in range(min(4, len(crossing.jets))):
            expected = network_score(patch[j], weights, biases, (5, 9, 4))
            assert beats[1 + j] >> 24 == expected
        assert all(beat >> 24 == 0 for beat in beats[5:])
