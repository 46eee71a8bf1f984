# =============================================================================
# test_bdt_jets.py : sort ties across inputs, few jets and empty crossings
# =============================================================================
import cocotb

from common import check_latency, check_scores, expect_bad, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import RINGS, SECTORS, Jet, probe_tree

SCORE_STEP = 32


def tie_jets(run, b, mode):
    """One jet per input at equal ET, at one global position (mode 0), one global eta (1) or one phi (2)."""
    rng = run.rng
    et = int(rng.integers(200, 8000))
    phi = int(rng.integers(0, SECTORS))
    glob = int(rng.integers(run.num_inputs, RINGS))
    phis = rng.permutation(SECTORS)[:run.num_inputs]
    etas = rng.permutation(RINGS)[:run.num_inputs]
    jets = {}
    for p in range(run.num_inputs):
        eta = glob - run.config["eta_offset"][p]
        score = SCORE_STEP // 2 + SCORE_STEP * p
        veto = int(rng.integers(0, 2))
        if mode == 1:
            jets[p] = Jet(eta, int(phis[p]), et, veto, score)
        elif mode == 2:
            jets[p] = Jet(int(etas[p]), phi, et, veto, score)
        else:
            jets[p] = Jet(eta, phi, et, veto, score)
    return jets, et


def score_probes(run):
    """Thermometer probes on the SCORE of jets 1 to 4, then on eta, phi and VETO."""
    probes = []
    for rank in range(4):
        for step in range(1, run.num_inputs):
            probes.append((12 + rank, SCORE_STEP * step, 1 << (4 * rank)))
    extra = [(4 + rank, 6, 1 << 2 * rank) for rank in range(4)] + \
        [(8 + rank, 8, 3 << 2 * rank) for rank in range(4)] + [(16 + rank, 0, 5 << rank) for rank in range(4)]
    probes += extra
    return [probe_tree(feature, threshold, weight) for feature, threshold, weight in probes[:run.max_trees]]


@cocotb.test()
async def test_ties_across_inputs(dut):
    run = scenario(dut, "ties_across_inputs", seed=401, crossings=36, skew=20, orbit=24)
    run.config["eta_offset"] = list(range(run.num_inputs))
    run.config["thresholds"] = [-1, 100, 1000, 5000]
    for b in range(run.crossings):
        jets, et = tie_jets(run, b, b % 3)
        for p in range(run.num_inputs):
            frame = run.frame(p, b)
            others = [jet for jet in frame.jets if jet.et < et and (jet.eta, jet.phi) != (jets[p].eta, jets[p].phi)]
            frame.jets = ([jets[p]] + others)[:6]
    run.trees = score_probes(run)
    run.tree_count = len(run.trees)
    run.checks.append(check_scores())
    run.checks.append(expect_bad(run, {}))
    run.checks.append(check_latency(minimum=30))
    await run_scenario(dut, run)


def feature_probes(run):
    """A probe above zero on every feature, pair features first."""
    order = list(range(24, 32)) + [2, 3, 6, 7, 10, 11, 14, 15, 18, 19] + list(range(0, 2)) + \
        [4, 5, 8, 9, 12, 13, 16, 17] + list(range(20, 24))
    probes = [probe_tree(feature, 0, 1 << (index % 15)) for index, feature in enumerate(order)]
    probes += [probe_tree(feature, 1 + index, -(1 << (index % 12))) for index, feature in enumerate(order)]
    return probes[:run.max_trees]


@cocotb.test()
async def test_few_jets(dut):
    run = scenario(dut, "few_jets", seed=402, crossings=40, skew=30, orbit=24, jet_count=0)
    run.random_config()
    run.config["bias"] = 100
    run.config["thresholds"] = [-1, 0, 1, 2000]
    rng = run.rng
    for b in range(run.crossings):
        total = [0, 0, 1, 2, 3][b % 5]
        for jet_index in range(total):
            p = int(rng.integers(0, run.num_inputs))
            frame = run.frame(p, b)
            taken = {(jet.eta, jet.phi) for jet in frame.jets}
            jet = Jet(int(rng.integers(0, RINGS)), int(rng.integers(0, SECTORS)), int(rng.integers(0, 8192)),
                      int(rng.integers(0, 2)), int(rng.integers(0, 256)))
            if (jet.eta, jet.phi) not in taken:
                frame.jets.append(jet)
                frame.jets.sort(key=lambda item: -item.et)
    run.trees = feature_probes(run)
    run.tree_count = len(run.trees)
    run.checks.append(check_scores())
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)
