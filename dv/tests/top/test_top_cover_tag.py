# =============================================================================
# test_top_cover_tag.py : tagger cover points of the tag build
# =============================================================================
import cocotb
import numpy as np

from common import frame_of, quiet, register_reads, tag_build, with_shower
from pjt_tb import Scenario, run_scenario
from pjt_tb.scoreboard import header_fields, jet_fields
from pjt_tb.stimulus import MAC_OP_COUNT, SEED_THRESHOLD, ApbOp
from test_top_random import macs_per_crossing
from test_top_registers import expected_scores, network_ops, network_params

TAG_JETS = 4
SHOWERS = [(3, 2, 460, 0.35), (7, 8, 380, 0.35), (10, 13, 300, 0.35), (12, 4, 240, 0.3), (5, 15, 150, 0.3),
           (1, 10, 120, 0.3)]


def tag_scenario(dut, name, crossings, seed):
    """A run scored with a parameter set whose scores sit mostly off 0 and 255."""
    tag = tag_build(dut)
    if not tag:
        raise AssertionError("this module runs on the tag build only (TAG_BUILD = 1)")
    run = Scenario(tag, crossings, seed=seed, skew=12, name=name)
    ops = network_ops(np.random.default_rng(seed))
    run.setup = ops + [ApbOp(True, SEED_THRESHOLD, 16, label="threshold")]
    run.finalize()
    return run, network_params(ops)


def scores_of(frame):
    return [jet_fields(beat)["score"] for beat in frame[1][1:1 + TAG_JETS]]


def score_check(run, params, crossings, jets=None, edge=False):
    """Scores of jets 1 to 4 against the model, and the stimulus they rely on."""

    def check(board):
        errors = []
        useful = 0
        for n in crossings:
            frame = frame_of(board, n)
            if frame is None:
                errors.append(f"crossing {n}: no frame")
                continue
            header = header_fields(frame[1][0])
            want = expected_scores(run, n, header["link_mask"], params)
            seen = scores_of(frame)
            if seen != want:
                errors.append(f"crossing {n}: scores {seen}, model {want}")
            if jets is not None and header["jet_count"] != jets[n]:
                errors.append(f"crossing {n}: JET_COUNT {header['jet_count']}, the map has {jets[n]} jets")
            for slot in range(header["jet_count"], 6):
                if frame[1][1 + slot]:
                    errors.append(f"crossing {n}: jet slot {slot + 1} of {header['jet_count']} jets not zero")
            leading = [jet_fields(beat) for beat in frame[1][1:1 + TAG_JETS]]
            for jet, value in zip(leading, want):
                if jet["valid"] and 0 < value < 255 and (not edge or jet["eta"] in (0, 13)):
                    useful += 1
        if useful < len(crossings) // 2:
            errors.append(f"stimulus: only {useful} checked scores sit off 0 and 255")
        return errors

    return check


@cocotb.test()
async def test_edge_patch_scores(dut):
    run, params = tag_scenario(dut, "edge_patch_scores", 10, seed=31)

    # Leading jets on the first and last ring, alone and with others
    run.set_map(2, *with_shower(quiet(), 0, 5, 420, spread=0.45))
    run.set_map(3, *with_shower(quiet(), 13, 11, 420, spread=0.45))
    run.set_map(4, *with_shower(with_shower(quiet(), 0, 17, 400, spread=0.4), 13, 0, 380, spread=0.4))
    both = with_shower(with_shower(quiet(), 13, 8, 450, spread=0.5), 0, 14, 300, spread=0.3)
    run.set_map(5, *with_shower(with_shower(both, 6, 3, 250), 9, 15, 200))
    run.set_map(6, *with_shower(quiet(), 1, 2, 420, spread=0.45))
    run.set_map(7, *with_shower(quiet(), 12, 9, 420, spread=0.45))

    def edges(board):
        errors = []
        for n, rings in ((2, {0}), (3, {13}), (4, {0, 13}), (5, {0, 13})):
            frame = frame_of(board, n)
            if frame is None:
                continue
            seen = {jet["eta"] for jet in map(jet_fields, frame[1][1:1 + TAG_JETS]) if jet["valid"]}
            if not rings <= seen:
                errors.append(f"stimulus: crossing {n} has no leading jet on rings {sorted(rings - seen)}")
        return errors

    run.checks.append(edges)
    run.checks.append(score_check(run, params, range(2, 8), edge=True))
    await run_scenario(dut, run)


@cocotb.test()
async def test_absent_jets_schedule(dut):
    counts = [4, 0, 3, 1, 2, 0, 4, 2, 1, 3, 0, 0, 6, 1, 4]
    run, params = tag_scenario(dut, "absent_jets_schedule", len(counts) + 2, seed=37)

    # Back-to-back crossings with zero to four leading jets in every order
    jets = {}
    for n, count in enumerate(counts, start=1):
        base = quiet()
        for eta, phi, energy, spread in SHOWERS[:count]:
            base = with_shower(base, eta, (phi + 2 * n) % 18, energy, spread=spread)
        run.set_map(n, *base)
        jets[n] = count

    def mac_count(board):
        reads = register_reads(board, MAC_OP_COUNT)
        want = macs_per_crossing() * len(board.frames)
        seen = reads[-1][1] if reads else None
        if seen != want:
            return [f"MAC_OP_COUNT read {seen}, {len(board.frames)} frames give {want}"]
        return []

    run.checks.append(score_check(run, params, range(1, len(counts) + 1), jets=jets))
    run.checks.append(mac_count)
    await run_scenario(dut, run)
