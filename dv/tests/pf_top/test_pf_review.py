# =============================================================================
# test_pf_review.py : design-review cases F1 to F7
# =============================================================================
import cocotb
from pjt_pf_model.frames import Track

from common import candidate_mix, check_final, check_latency, expect_empty, expect_headers, scenario
from pjt_pf_tb import run_scenario, sizes
from pjt_pf_tb.stimulus import (CALO_EARLIEST, CALO_LATEST, DRAIN_CYCLES, JETS, TRACK_EARLIEST,
                                TRACK_LATEST, TRACKS, WEIGHT_ONE, WEIGHTS, latency, reset_config)
from test_pf_latency import calo_latest, track_latest

PUPPI_SUM_MAX = (1 << 32) - 1


def neutral_config(run):
    """Cuts under which every cluster of a neutral event yields a candidate."""
    run.config.update({"calo_scale": int(run.rng.integers(128, 256)), "neutral_min": 1, "puppi_min": 1})
    run.config["weight"] = [64 + (WEIGHT_ONE - 64) * i // (WEIGHTS - 1) for i in range(WEIGHTS)]


def every_cluster_neutral(board):
    """Stimulus check: each frame has a neutral candidate for every cluster."""
    run = board.scenario
    wanted = JETS * run.num_calo
    short = [prediction.b for prediction in run.predictions
             if not prediction.empty and prediction.result.neutral_count != wanted]
    return [f"crossings {short[:8]} have fewer than {wanted} neutral candidates"] if short else []


def clean(run, expected=None):
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings, expected=expected))
    run.checks.append(check_final)
    run.checks.append(candidate_mix)


# -----------------------------------------------------------------------------
# F1 and F2
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_f1_moving_clusters(dut):
    """Clusters that change position and ET every crossing, each with a neutral remainder."""
    run = scenario(dut, "f1_moving_clusters", seed=701, crossings=64, orbit=32, neutral=True)
    neutral_config(run)
    clean(run)
    await run_scenario(dut, run)


@cocotb.test()
async def test_f2_full_rate(dut):
    """Twelve tracks on every link and a neutral candidate on every cluster, every crossing."""
    run = scenario(dut, "f2_full_rate", seed=702, crossings=64, orbit=32, neutral=True, clusters=JETS,
                   tracks=TRACKS)
    neutral_config(run)
    clean(run)
    run.checks.append(every_cluster_neutral)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# F3
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_f3_same_clock_pair(dut):
    """A primary-vertex track and a pile-up track near one cluster, read in the same clock.

    With a single link the two tracks are placed in adjacent slots, the closest that size allows.
    """
    run = scenario(dut, "f3_same_clock_pair", seed=703, crossings=40, orbit=20, clusters=JETS,
                   primary_share=0.95)
    rng = run.rng
    pairs = {}
    for b, event in enumerate(run.events):
        jet = event.jets[0][int(rng.integers(0, JETS))]
        eta = 8 * (jet.eta + run.config["eta_offset"][0]) + 4
        phi = 8 * jet.phi + 4
        far = event.primary + (300 if event.primary < 0 else -300)
        k = int(rng.integers(0, TRACKS - 1))
        second = (1, k) if run.num_track > 1 else (0, k + 1)
        event.tracks[0][k] = Track(True, int(rng.integers(41, 80)), eta + 1, phi, event.primary, 1, 7)
        event.tracks[second[0]][second[1]] = Track(True, int(rng.integers(20, 40)), eta, (phi - 1) % 144, far, 0, 7)
        pairs[b] = (k, 12 * second[0] + second[1])
    run.config.update({"quality_min": 0, "pt_min": 0, "vertex_pt_cap": 40, "vertex_min": 1, "dz_max": 64,
                       "dr2_link": 64})

    def pair_split(board):
        """Stimulus check: the first track is from the vertex, the second is pile-up, both linked."""
        errors = []
        for prediction in board.scenario.predictions:
            result = prediction.result
            primary, pileup = pairs[prediction.b]
            if not (result.from_vertex[primary] and not result.from_vertex[pileup]
                    and result.link[primary] >= 0 and result.link[primary] == result.link[pileup]):
                errors.append(f"crossing {prediction.b}: tracks {primary} and {pileup} are not a vertex and a "
                              f"pile-up track on one cluster")
        return errors[:8]

    run.checks.append(pair_split)
    clean(run)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# F4
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_f4_calo_latest(dut):
    await calo_latest(dut, seed=704)


@cocotb.test()
async def test_f4_track_latest(dut):
    await track_latest(dut, seed=705)


# -----------------------------------------------------------------------------
# F5
# -----------------------------------------------------------------------------
def early_edge(dut, name, seed, crossings, orbit):
    num_calo, num_track = sizes(dut)
    skew = ([CALO_LATEST - CALO_EARLIEST] * num_calo, [TRACK_LATEST - TRACK_EARLIEST] * num_track)
    return scenario(dut, name, seed=seed, crossings=crossings, orbit=orbit, skew=skew, delay=0,
                    config=reset_config(num_calo, num_track))


@cocotb.test()
async def test_f5_early_after_reset(dut):
    """Headers at s - 44 with ALIGN_DELAY 0, the first of them right after reset."""
    run = early_edge(dut, "f5_early_after_reset", 706, 24, 8)
    run.finalize(setup=[])
    run.notes.append(f"lock marker in cycle {run.lock_cycle}, first header in cycle "
                     f"{run.start(0) + TRACK_EARLIEST}")
    run.checks.append(expect_headers({0: {"EMPTY": 0, "CALO_BAD_MASK": 0, "TRACK_BAD_MASK": 0, "ORBIT_START": 1}}))
    clean(run, expected=latency(run.num_calo) + TRACK_LATEST - TRACK_EARLIEST)
    await run_scenario(dut, run)


@cocotb.test()
async def test_f5_early_after_resync(dut):
    """Headers at s - 44 with ALIGN_DELAY 0, relocking at the first marker after the drain."""
    run = early_edge(dut, "f5_early_after_resync", 707, 48, 8)
    run.finalize(setup=[])
    restart = 24

    # The relock crossing's headers are the first writes after the clear at t + 81
    complete = run.start(restart) + TRACK_EARLIEST - DRAIN_CYCLES - 1
    run.resync(complete - 2, restart)
    assert run.start(restart - 8) - 1 <= complete + DRAIN_CYCLES
    run.checks.append(expect_headers({restart: {"EMPTY": 0, "CALO_BAD_MASK": 0, "TRACK_BAD_MASK": 0,
                                                "ORBIT_START": 1}}))
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings - restart + 8, expected=latency(run.num_calo) + TRACK_LATEST
                                    - TRACK_EARLIEST))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# F7
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_f7_puppi_cap(dut):
    """PUPPI_PT_CAP at 255 with vertex tracks of pT above it on the cluster centres."""
    run = scenario(dut, "f7_puppi_cap", seed=708, crossings=32, orbit=16, clusters=JETS, primary_share=0.9)
    rng = run.rng
    run.config.update({"puppi_pt_cap": 255, "dr2_min": 1, "dr2_puppi": 255, "quality_min": 0, "pt_min": 0,
                       "dz_max": 40})
    for event in run.events:
        p = int(rng.integers(0, run.num_calo))
        jet = event.jets[p][int(rng.integers(0, JETS))]
        eta = 8 * (jet.eta + run.config["eta_offset"][p]) + 4
        for t in range(run.num_track):
            for k in range(TRACKS):
                pt = int(rng.choice([256, 1000, 8191, int(rng.integers(256, 8192))]))
                event.tracks[t][k] = Track(True, pt, eta, 8 * jet.phi + 4, event.primary, 1, 7)

    # Seventeen capped terms at dr2 0 pass 2^32, which one link of 12 tracks cannot reach
    capped = 255 * 255 * 4096
    target = PUPPI_SUM_MAX if TRACKS * run.num_track * capped > PUPPI_SUM_MAX else TRACKS * capped

    def saturated(board):
        """Stimulus check: the cluster under the tracks reaches the capped sum or saturates."""
        sums = [int(max(prediction.result.puppi_sum)) for prediction in board.scenario.predictions
                if not prediction.empty]
        reached = sum(value >= target for value in sums)
        board.notes.append(f"{reached} of {len(sums)} crossings reach a PUPPI sum of {target}")
        return [] if reached == len(sums) and sums else [f"PUPPI sum {target} reached on {reached} of {len(sums)}"]

    run.checks.append(saturated)
    clean(run)
    await run_scenario(dut, run)
