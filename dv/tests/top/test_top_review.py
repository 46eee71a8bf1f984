# =============================================================================
# test_top_review.py : directed cases from the design review
# =============================================================================
import cocotb
import numpy as np

from common import expect_headers, final_register, frame_of, header_of, quiet, tag_build, with_shower
from pjt_model import cluster, crc_words, network_score, patches
from pjt_tb import Scenario, run_scenario
from pjt_tb.scoreboard import header_fields, jet_fields
from pjt_tb.stimulus import (ALIGN_COUNT, APPLY_HOLD, BIASES, CONTROL, CRC_COUNT, CROSSING, DRAIN,
                             HEADER_DELAY, INCOMPLETE_COUNT, LINKS, ORBIT_ERROR_COUNT, RESYNC,
                             SEED_THRESHOLD, STATUS, TAG_BIAS, TAG_SHIFT, TAG_WEIGHT, WEIGHTS, ApbOp)

HOLD_LIMIT = 48
TAG_JETS = 4
SKEWED_LINK = 3
SKEW_AHEAD = 20

STATUS_LOCKED = 1 << 0
STATUS_DRAINING = 1 << 1
STATUS_PENDING = 1 << 2
STATUS_HOLD = 1 << 3
STATUS_EPOCH = 1 << 4


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------
class ReviewScenario(Scenario):
    """Adds a word 0 bunch counter changed after the CRC was computed."""

    def __init__(self, *args, **options):
        super().__init__(*args, **options)
        self.stale_bc = {}

    def network_writes(self, cycle=None, shifts=(10, 7, 6)):
        # Mostly positive weights keep the scores off 0 and 255, so sets differ
        weights = np.concatenate([self.rng.integers(-24, 48, 72), self.rng.integers(-16, 40, 144),
                                  self.rng.integers(8, 64, 4)])
        biases = np.concatenate([self.rng.integers(-300, 300, 8), self.rng.integers(-200, 200, 1)])
        ops = []
        for word in range(WEIGHTS // 4):
            value = sum((int(weights[4 * word + lane]) & 0xFF) << (8 * lane) for lane in range(4))
            ops.append(ApbOp(True, TAG_WEIGHT + 4 * word, value, cycle=cycle, label="weight"))
        for index in range(BIASES):
            ops.append(ApbOp(True, TAG_BIAS + 4 * index, int(biases[index]) & 0xFFFF, cycle=cycle, label="bias"))
        shift = shifts[0] | (shifts[1] << 8) | (shifts[2] << 16)
        ops.append(ApbOp(True, TAG_SHIFT, shift, cycle=cycle, label="shift"))
        return ops

    def stale_bunch_counter(self, link, n, value):
        self.stale_bc[(link, n)] = value
        self.frame_cache.pop(n, None)

    def frame(self, n):
        words = super().frame(n)
        for (link, frame), value in self.stale_bc.items():
            if frame == n:
                words[link][0] = (words[link][0] & ~(0xFFF << 16)) | ((value & 0xFFF) << 16)
        return words


def review_scenario(dut, name, crossings, **options):
    return ReviewScenario(tag_build(dut), crossings, name=name, **options).finalize()


def relock_after(run, resync_cycle):
    """First crossing whose lock marker falls after the drain of a resync."""
    first = -(-(resync_cycle + 2 + DRAIN + 10 - run.origin - 2 - run.extra) // CROSSING) + 1
    return run.lock(first)


def follow(run, op, cycle):
    """Access issued as soon as the port is free from the given cycle on."""
    op.cycle = cycle
    op.exact = False
    run.timed.append(op)
    return op


def four_jet_map(shift=0):
    base = quiet()
    for eta, phi, energy, spread in ((3, 2, 460, 0.45), (7, 8, 380, 0.35), (10, 13, 300, 0.5),
                                     (12, 4, 240, 0.3), (5, 15, 150, 0.4)):
        base = with_shower(base, eta, (phi + shift) % 18, energy, spread=spread)
    return base


# -----------------------------------------------------------------------------
# Network parameters from register writes
# -----------------------------------------------------------------------------
def network_params(ops, base=None):
    if base is None:
        weights = np.zeros(WEIGHTS, np.int64)
        biases = np.zeros(BIASES, np.int64)
        shifts = [0, 0, 0]
    else:
        weights, biases, shifts = base[0].copy(), base[1].copy(), list(base[2])
    for op in ops:
        if not op.write:
            continue
        if TAG_WEIGHT <= op.addr < TAG_WEIGHT + WEIGHTS:
            word = (op.addr - TAG_WEIGHT) // 4
            for lane in range(4):
                if 4 * word + lane < WEIGHTS and (op.strobe >> lane) & 1:
                    weights[4 * word + lane] = (op.data >> (8 * lane)) & 0xFF
        elif TAG_BIAS <= op.addr < TAG_BIAS + 4 * BIASES:
            biases[(op.addr - TAG_BIAS) // 4] = op.data & 0xFFFF
        elif op.addr == TAG_SHIFT:
            shifts = [op.data & 0x1F, (op.data >> 8) & 0x1F, (op.data >> 16) & 0x1F]
    return weights, biases, tuple(shifts)


def expected_scores(run, n, link_mask, params):
    """Scores of jets 1 to 4 of crossing n under one parameter set."""
    cfg = run.config_of(n)
    ecal, hcal = run.raw_map(n, link_mask)
    result = cluster(ecal[None], hcal[None], np.array([cfg["threshold"]]), np.array([cfg["fraction"]]))
    patch = patches(result["ecal"], result["hcal"], result["eta"][:, :TAG_JETS], result["phi"][:, :TAG_JETS])
    scores = np.asarray(network_score(patch, *params)).reshape(1, TAG_JETS)
    return [int(value) for value in np.where(result["valid"][:, :TAG_JETS], scores, 0)[0]]


def expected_jets(run, n, threshold):
    cfg = run.config_of(n)
    ecal, hcal = run.raw_map(n, cfg["mask"])
    result = cluster(ecal[None], hcal[None], np.array([threshold]), np.array([cfg["fraction"]]))
    return [(int(result["et"][0, slot]), int(result["eta"][0, slot]), int(result["phi"][0, slot]))
            for slot in range(6) if result["valid"][0, slot]]


def seen_jets(frame):
    jets = [jet_fields(beat) for beat in frame[1][1:]]
    return [(jet["et"], jet["eta"], jet["phi"]) for jet in jets if jet["valid"]]


def seen_scores(frame):
    return [jet_fields(beat)["score"] for beat in frame[1][1:1 + TAG_JETS]]


def score_check(run, cases):
    """Scores of each (crossing, parameter set, other set, label) case, in the tag build."""

    def check(board):
        if not run.tag_build:
            return []
        errors = []
        for n, params, other, label in cases:
            frame = frame_of(board, n)
            if frame is None:
                errors.append(f"crossing {n}: no frame")
                continue
            mask = header_fields(frame[1][0])["link_mask"]
            want = expected_scores(run, n, mask, params)
            previous = expected_scores(run, n, mask, other)
            if want == previous:
                errors.append(f"stimulus: crossing {n} scores {want} do not tell the parameter sets apart")
            if seen_scores(frame) != want:
                errors.append(f"crossing {n}: scores {seen_scores(frame)}, {label} gives {want}, "
                              f"previous set gives {previous}")
        return errors

    return check


# -----------------------------------------------------------------------------
# Access and frame checks
# -----------------------------------------------------------------------------
def one_wait_state(board, op):
    done = getattr(op, "done", None)
    board.notes.append(f"{op.label}: setup in cycle {op.cycle}, ready in cycle {done}")
    if done is None:
        return [f"{op.label}: access from cycle {op.cycle} never completed"]
    if done != op.cycle + 2 or board.recorder.pready[op.cycle + 1]:
        return [f"{op.label}: setup in cycle {op.cycle}, apb_pready high in cycle {done}, "
                f"expected exactly one wait state (ready in cycle {op.cycle + 2})"]
    return []


def held_until_window_closes(board, op, window_start):
    done = getattr(op, "done", None)
    board.notes.append(f"{op.label}: setup in cycle {op.cycle}, ready in cycle {done}, "
                       f"window opened in cycle {window_start}")
    if done is None:
        return [f"{op.label}: held write from cycle {op.cycle} never completed"]
    errors = []
    if done <= op.cycle + 2:
        errors.append(f"{op.label}: completed in cycle {done} with one wait state, the hold window "
                      f"opened in cycle {window_start}")
    if done > window_start + HOLD_LIMIT + 1:
        errors.append(f"{op.label}: completed in cycle {done}, the window opened in cycle {window_start} "
                      f"must close by cycle {window_start + HOLD_LIMIT}")
    ready = [cycle for cycle in range(op.cycle + 1, done) if board.recorder.pready[cycle]]
    if ready:
        errors.append(f"{op.label}: apb_pready high in cycles {ready} before completion")
    return errors


def write_for(run, op, window_start):
    if run.tag_build:
        return lambda board: held_until_window_closes(board, op, window_start)
    return lambda board: one_wait_state(board, op)


def expect_registers(table):
    def check(board):
        errors = []
        for offset, value in table.items():
            seen = final_register(board, offset)
            if seen != value:
                errors.append(f"register {offset:#05x} read {seen}, expected {value}")
        return errors

    return check


def resync_cycles(board):
    cycles = [cycle for cycle, addr, value, strobe in board.recorder.writes
              if (addr & 0xFFC) == CONTROL and value & RESYNC and strobe & 1]
    board.notes.append(f"resync writes completed in cycles {cycles}")
    return cycles


def status_check(op, want, label):
    def check(board):
        if op.result is None:
            return [f"{label}: STATUS read never completed"]
        errors = []
        for bit, name in ((STATUS_LOCKED, "LOCKED"), (STATUS_DRAINING, "DRAINING"),
                          (STATUS_PENDING, "MARKER_PENDING"), (STATUS_HOLD, "WEIGHT_HOLD"),
                          (STATUS_EPOCH, "EPOCH")):
            if name in want and bool(op.result & bit) != bool(want[name]):
                errors.append(f"{label}: STATUS {op.result:#x}, {name} expected {want[name]}")
        return errors

    return check


# -----------------------------------------------------------------------------
# Apply hold after an apply
# -----------------------------------------------------------------------------
def threshold_map():
    """Jets that differ between seed thresholds 10, 20 and 30."""
    ecal, hcal = with_shower(quiet(), 5, 6, 420)
    ecal[10, 12] = 16
    ecal[2, 14] = 26
    ecal[12, 1] = 34
    return ecal, hcal


@cocotb.test()
async def test_apply_hold_after_apply(dut):
    run = review_scenario(dut, "apply_hold_after_apply", crossings=64, skew=20, orbit=16)
    run.configure(threshold=10)
    run.finalize()
    for n in range(64):
        run.set_map(n, *threshold_map())

    # Apply of 20 at crossing 16, hold over crossing 32, apply of 30 at crossing 48
    run.burst(run.start(6), [ApbOp(True, SEED_THRESHOLD, 20, label="threshold 20")])
    run.change_config(16, threshold=20)
    run.burst(run.start(20), [ApbOp(True, CONTROL, APPLY_HOLD, label="hold"),
                              ApbOp(True, SEED_THRESHOLD, 30, label="threshold 30")])
    run.burst(run.start(36), [ApbOp(True, CONTROL, 0, label="release")])
    run.change_config(48, threshold=30)

    # No hold window after the held marker, so no write waits
    status = ApbOp(False, STATUS, label="status after held marker")
    weights = [ApbOp(True, TAG_WEIGHT + 4 * word, 0x11223344 * (word + 1) & 0xFFFFFFFF,
                     label=f"weight word {word} after held marker") for word in range(6)]
    run.burst(run.start(32) + 2, [status] + weights)
    run.checks.append(status_check(status, {"WEIGHT_HOLD": 0, "EPOCH": 0, "LOCKED": 1}, "after held marker"))
    for op in weights:
        run.checks.append(lambda board, op=op: one_wait_state(board, op))

    epochs = {n: {"epoch": 1 if n < 16 or n >= 48 else 0} for n in range(0, 64, 4)}
    epochs.update({16: {"epoch": 0, "orbit_start": 1}, 31: {"epoch": 0}, 32: {"epoch": 0, "orbit_start": 1},
                   47: {"epoch": 0}, 48: {"epoch": 1, "orbit_start": 1}})
    run.checks.append(expect_headers(epochs))

    def thresholds(board):
        errors = []
        by_threshold = {value: expected_jets(run, 32, value) for value in (10, 20, 30)}
        if len({tuple(jets) for jets in by_threshold.values()}) != 3:
            errors.append(f"stimulus: thresholds 10, 20 and 30 give the same jets {by_threshold}")
        for n in range(0, 64):
            want = 10 if n < 16 else 20 if n < 48 else 30
            frame = frame_of(board, n)
            if frame is None:
                errors.append(f"crossing {n}: no frame")
            elif seen_jets(frame) != by_threshold[want]:
                found = [value for value, jets in by_threshold.items() if jets == seen_jets(frame)]
                errors.append(f"crossing {n}: jets {seen_jets(frame)} match threshold {found}, "
                              f"expected threshold {want}")
        return errors

    run.checks.append(thresholds)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Slot choice by the local frame counter
# -----------------------------------------------------------------------------
def skewed_run(dut, name):
    offsets = [0] * LINKS
    offsets[SKEWED_LINK] = SKEW_AHEAD
    run = review_scenario(dut, name, crossings=12, skew=offsets)
    for n in range(12):
        run.set_map(n, *with_shower(quiet(), 2 + n % 10, (3 + 5 * n) % 18, 300 + 10 * n, spread=0.4))
    return run


def slot_checks(run, counts):
    def check(board):
        errors = []
        for n in range(12):
            header = header_of(board, n)
            if header is None:
                errors.append(f"crossing {n}: no frame")
                continue
            want_bad = 1 << SKEWED_LINK if n == 5 else 0
            if header["bad_mask"] != want_bad or header["empty"] != int(n == 5):
                errors.append(f"crossing {n}: bad mask {header['bad_mask']:#x} EMPTY {header['empty']}, "
                              f"expected {want_bad:#x} and {int(n == 5)}")
        frame = frame_of(board, 4)
        if frame is not None:
            jets = seen_jets(frame)
            want = expected_jets(run, 4, run.config_of(4)["threshold"])
            if jets != want or not jets or jets[0][1:] != (2 + 4, (3 + 20) % 18):
                errors.append(f"crossing 4: jets {jets}, expected its own shower {want}")
        for base, name in ((ALIGN_COUNT, "ALIGN_ERROR_COUNT"), (CRC_COUNT, "CRC_ERROR_COUNT"),
                           (INCOMPLETE_COUNT, "INCOMPLETE_COUNT")):
            for link in range(LINKS):
                want = counts.get(name, 0) if link == SKEWED_LINK else 0
                seen = final_register(board, base + 4 * link)
                if seen != want:
                    errors.append(f"{name}[{link}] read {seen}, expected {want}")
        return errors

    return check


@cocotb.test()
async def test_slot_wrong_bc_crc_recomputed(dut):
    run = skewed_run(dut, "slot_wrong_bc_crc_recomputed")
    run.wrong_bc(SKEWED_LINK, 5, 4)
    run.checks.append(slot_checks(run, {"ALIGN_ERROR_COUNT": 1}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_slot_wrong_bc_crc_stale(dut):
    run = skewed_run(dut, "slot_wrong_bc_crc_stale")
    run.stale_bunch_counter(SKEWED_LINK, 5, 4)

    def stale(board):
        words = run.frame(5)[SKEWED_LINK]
        if crc_words(words) == words[13] >> 16 or (words[0] >> 16) & 0xFFF != 4:
            return ["stimulus: frame 5 of the skewed link does not carry bc 4 with a stale CRC"]
        return []

    run.checks.append(stale)
    run.checks.append(slot_checks(run, {"ALIGN_ERROR_COUNT": 1, "CRC_ERROR_COUNT": 1}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_slot_lost_word_0(dut):
    run = skewed_run(dut, "slot_lost_word_0")
    run.lose(SKEWED_LINK, 5, [0])
    run.checks.append(slot_checks(run, {"ALIGN_ERROR_COUNT": 1, "INCOMPLETE_COUNT": 1}))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Resync around crossing 0 of a new epoch
# -----------------------------------------------------------------------------
ORBIT_START = 24
HELD_WEIGHT_WORD = 54
HELD_WEIGHT_VALUE = 0x3C083010


@cocotb.test()
async def test_resync_in_crossing_0(dut):
    run = review_scenario(dut, "resync_in_crossing_0", crossings=10, skew=20, orbit=None)
    old = network_params(run.setup)
    ops = run.network_writes(shifts=(9, 8, 7)) if run.tag_build else []
    ops.append(ApbOp(True, SEED_THRESHOLD, 20, label="threshold"))
    run.burst(run.start(2), ops)
    new = network_params(ops, old)
    run.orbit_marker(ORBIT_START)
    run.change_config(ORBIT_START, threshold=20)

    # Resync a few cycles into crossing 0, then a weight write at once
    first = run.start(ORBIT_START)
    run.resync(first + 4)
    weight = follow(run, ApbOp(True, TAG_WEIGHT + 4 * HELD_WEIGHT_WORD, HELD_WEIGHT_VALUE,
                               label="weight after resync"), first + 7)
    after = network_params([weight], new)
    relock = relock_after(run, first + 4 + HOLD_LIMIT)
    for n in (ORBIT_START, relock, relock + 1):
        run.set_map(n, *four_jet_map(n))
    run.checks.append(write_for(run, weight, first))
    run.checks.append(expect_headers({ORBIT_START - 1: {"epoch": 1}, ORBIT_START: {"epoch": 0, "orbit_start": 1},
                                      relock: {"epoch": 1, "orbit_start": 1}, relock + 1: {"epoch": 1}}))

    def sequence(board):
        errors = []
        resyncs = resync_cycles(board)
        if not resyncs or not first <= resyncs[0] < first + CROSSING:
            errors.append(f"resync completed in cycles {resyncs}, planned in crossing 0 from cycle {first}")
        headers = [frame[0] for frame in board.frames
                   if first + HEADER_DELAY[run.tag_build] <= frame[0] < run.start(relock)]
        if headers != [first + HEADER_DELAY[run.tag_build]]:
            errors.append(f"frames at {headers} after crossing 0 started, expected crossing 0 only")
        return errors

    scores = score_check(run, ((ORBIT_START, new, old, "new set"),
                               (relock, after, new, "new set and the held weight")))

    run.checks += [sequence, scores]
    await run_scenario(dut, run)


@cocotb.test()
async def test_resync_before_crossing_0(dut):
    run = review_scenario(dut, "resync_before_crossing_0", crossings=10, skew=20, delay=40, orbit=None)
    old = network_params(run.setup)
    ops = run.network_writes(shifts=(9, 8, 7)) if run.tag_build else []
    ops.append(ApbOp(True, SEED_THRESHOLD, 20, label="threshold"))
    run.burst(run.start(2), ops)
    new = network_params(ops, old)

    # Accepted marker, then a resync before its crossing starts
    run.orbit_marker(ORBIT_START)
    first = run.start(ORBIT_START)
    marker = run.marker_cycle(ORBIT_START)
    status_pending = ApbOp(False, STATUS, label="status with marker pending")
    run.burst(marker + 4, [status_pending])
    run.resync(first - 12)
    weight = follow(run, ApbOp(True, TAG_WEIGHT + 4 * HELD_WEIGHT_WORD, HELD_WEIGHT_VALUE,
                               label="weight after dropping resync"), first - 9)
    status_drain = follow(run, ApbOp(False, STATUS, label="status in drain"), first + 10)
    after = network_params([weight], new)
    relock = relock_after(run, first)
    run.change_config(relock, threshold=20)
    for n in (ORBIT_START - 1, relock, relock + 1):
        run.set_map(n, *four_jet_map(n))

    run.checks.append(lambda board: one_wait_state(board, weight))
    run.checks.append(status_check(status_pending, {"MARKER_PENDING": 1, "LOCKED": 1, "EPOCH": 1},
                                   "marker pending"))
    run.checks.append(status_check(status_drain, {"LOCKED": 0, "DRAINING": 1, "MARKER_PENDING": 0,
                                                  "WEIGHT_HOLD": 0, "EPOCH": 1}, "drain"))
    run.checks.append(expect_headers({ORBIT_START - 1: {"epoch": 1, "bc": ORBIT_START - 1},
                                      relock: {"epoch": 0, "orbit_start": 1, "bc": 0},
                                      relock + 1: {"epoch": 0}}))
    run.checks.append(expect_registers({ORBIT_ERROR_COUNT: 0}))

    def dropped(board):
        errors = []
        late = [frame[0] for frame in board.frames
                if first + HEADER_DELAY[run.tag_build] <= frame[0] < run.start(relock)]
        if late:
            errors.append(f"frames with headers in cycles {late} after the dropping resync")
        return errors

    scores = score_check(run, ((relock, after, old, "the shadows at relock"),))

    run.checks += [dropped, scores]
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Held weight write, resync and crossings in the tagger at once
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_held_write_resync_in_tagger(dut):
    run = review_scenario(dut, "held_write_resync", crossings=12, skew=20, orbit=None)
    old = network_params(run.setup)
    ops = run.network_writes(shifts=(9, 8, 7)) if run.tag_build else []
    run.burst(run.start(2), ops + [ApbOp(True, SEED_THRESHOLD, 20, label="threshold")])
    new = network_params(ops, old)
    run.orbit_marker(ORBIT_START)
    run.change_config(ORBIT_START, threshold=20)

    # Weight write in the window, resync queued behind it
    first = run.start(ORBIT_START)
    weight = ApbOp(True, TAG_WEIGHT + 4 * HELD_WEIGHT_WORD, HELD_WEIGHT_VALUE, label="weight in window")
    run.burst(first + 2, [weight])
    run.resync(first + 3)
    run.timed[-1].exact = False
    after = network_params([weight], new)
    relock = relock_after(run, first + HOLD_LIMIT + 8)

    # The relock apply opens a window of its own
    relock_weight = ApbOp(True, TAG_WEIGHT, 0x01020304, label="weight in relock window")
    run.burst(run.start(relock) + 2, [relock_weight])
    for n in range(ORBIT_START - 2, ORBIT_START + 5):
        run.set_map(n, *four_jet_map(n))
    run.set_map(relock, *four_jet_map(relock))

    run.checks.append(write_for(run, weight, first))
    run.checks.append(write_for(run, relock_weight, run.start(relock)))

    def around_resync(board):
        errors = []
        resyncs = resync_cycles(board)
        done = getattr(weight, "done", None)
        if not resyncs or done is None or resyncs[0] <= done:
            return [f"resync completed in cycles {resyncs}, weight write in cycle {done}"]
        cut = resyncs[0]
        started = [n for n in range(0, ORBIT_START + 8) if run.start(n) <= cut]
        for n in started:
            frame = frame_of(board, n)
            if frame is None:
                errors.append(f"crossing {n} started in cycle {run.start(n)} before the resync in cycle {cut}: "
                              f"no frame")
                continue
            header = header_fields(frame[1][0])
            want_bc = n if n < ORBIT_START else n - ORBIT_START
            if header["empty"] or header["bc"] != want_bc or header["epoch"] != int(n < ORBIT_START):
                errors.append(f"crossing {n}: header {header}, expected bc {want_bc} and a full frame")
        last = max(started)
        stray = [frame[0] for frame in board.frames
                 if run.start(last) + HEADER_DELAY[run.tag_build] < frame[0] < run.start(relock)]
        if stray:
            errors.append(f"frames at {stray} after the last started crossing {last}")
        headers = [frame[0] for frame in board.frames if frame[0] >= run.start(relock)]
        want = [run.start(n) + HEADER_DELAY[run.tag_build] for n in range(relock, relock + len(headers))]
        if headers != want or len(headers) < 10:
            errors.append(f"after relock frames at {headers[:14]}, expected one per crossing at {want[:14]}")
        return errors

    scores = score_check(run, ((ORBIT_START, new, old, "new set"),
                               (relock, after, new, "new set and the held weight")))

    run.checks += [around_resync, scores]
    await run_scenario(dut, run)
