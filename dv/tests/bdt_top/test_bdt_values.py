# =============================================================================
# test_bdt_values.py : score thresholds, saturation, sparse crossings and ties
# =============================================================================
import cocotb

from common import check_banks, check_scores, expect_beats, expected_score, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (BIAS, ET_MAX, ETA_OFFSET, ETA_OFFSET_MAX, JETS, RINGS, SECTORS, Jet, Tree,
                                 estimate_features, probe_tree, write)

BIAS_MIN = -(1 << 21)
BIAS_MAX = (1 << 21) - 1
LEAF_MIN = -32768
LEAF_MAX = 32767
SATURATE = 65535
NJET = 22
UNUSED = (0, 0xFFFF)


def weight(index):
    """Distinct leaf weights inside the 16-bit leaf range."""
    return 1 << index if index < 15 else 3 << (index - 15)


def spread(run, b, jets, first=0):
    """Place the jets over the inputs in turn, at most six to a frame."""
    frames = [run.frame(p, b) for p in range(run.num_inputs)]
    for frame in frames:
        frame.jets = []
    for index, jet in enumerate(jets):
        frame = frames[(first + index) % run.num_inputs]
        if len(frame.jets) >= JETS:
            frame = next(item for item in frames if len(item.jets) < JETS)
        frame.jets.append(jet)
    for frame in frames:
        frame.jets.sort(key=lambda jet: -jet.et)


def distinct_jets(run, count, et=None):
    """Jets at distinct cells, so no frame holds two at one position."""
    cells = run.rng.choice(RINGS * SECTORS, size=count, replace=False)
    return [Jet(int(cell) // SECTORS, int(cell) % SECTORS,
                int(run.rng.integers(1, ET_MAX + 1)) if et is None else et, int(run.rng.integers(0, 2)),
                int(run.rng.integers(0, 256))) for cell in cells]


# -----------------------------------------------------------------------------
# Scores at the decision thresholds
# -----------------------------------------------------------------------------
def njet_trees(count):
    """One fine tree and count - 1 coarse trees, all keyed on NJET.

    The coarse trees add the smallest leaf for NJET 0 and 1, the largest for
    2 and 3, and zero from 4. The fine tree adds one more for NJET 1, 3 and
    5 or more, so each category pair lands on a threshold and one below it.
    """
    fine_nodes = [(NJET, 1), (NJET, 0), (NJET, 3), UNUSED, UNUSED, (NJET, 2), (NJET, 4)] + [UNUSED] * 8
    fine_leaves = [0] * 16
    fine_leaves[0], fine_leaves[4] = LEAF_MIN, LEAF_MIN + 1
    fine_leaves[8], fine_leaves[10] = LEAF_MAX - 1, LEAF_MAX
    fine_leaves[12], fine_leaves[14] = 0, 1
    coarse_nodes = [(NJET, 1), UNUSED, (NJET, 3)] + [UNUSED] * 12
    coarse_leaves = [LEAF_MIN] * 8 + [LEAF_MAX] * 4 + [0] * 4
    return [Tree(fine_nodes, fine_leaves)] + [Tree(coarse_nodes, coarse_leaves) for _ in range(count - 1)]


@cocotb.test()
async def test_score_at_thresholds(dut):
    """Scores equal to each decision threshold and one below, at the extremes of the score range."""
    orbit = 8
    biases = [BIAS_MIN, -1, -2, BIAS_MAX, 0]
    run = scenario(dut, "score_at_thresholds", seed=901, crossings=orbit * len(biases), skew=20, orbit=orbit,
                   jet_count=0)
    count = run.max_trees
    run.config["ht_threshold"] = 0
    run.config["bias"] = biases[0]
    run.config["thresholds"] = [BIAS_MIN + LEAF_MIN * count + 1, -1, 0, BIAS_MAX + LEAF_MAX * count]
    run.trees = njet_trees(count)
    run.tree_count = count
    for b in range(run.crossings):
        spread(run, b, distinct_jets(run, b % 6), first=b)
    run.finalize()
    for index, bias in enumerate(biases[1:], start=1):
        run.at(run.start(orbit * index - 4), write(BIAS, bias & 0x3FFFFF, label="bias"))

    def bank_of(b):
        config = dict(run.config)
        config["bias"] = biases[b // orbit]
        return config

    def reached(board):
        """Every threshold is met exactly by one crossing and missed by one by another."""
        scores = {expected_score(run, b, bank_of(b))[0] for b in range(run.crossings)}
        missing = [(k, value + delta) for k, value in enumerate(run.config["thresholds"]) for delta in (0, -1)
                   if value + delta not in scores]
        return [f"stimulus: no crossing scores {score} at threshold {k}" for k, score in missing]

    run.checks.append(reached)
    run.checks.append(check_banks(bank_of, range(run.crossings)))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Saturation of HT, MHT and the mass features
# -----------------------------------------------------------------------------
SATURATING = (20, 21, 30, 31)
PHIS = (0, 1, 17, 16, 2, 15, 3, 14)


@cocotb.test()
async def test_saturated_features(dut):
    """HT, MHT and the mass features at and just below 65,535, read through probes at 65,534 and 65,535."""
    run = scenario(dut, "saturated_features", seed=902, crossings=40, skew=20, orbit=24, jet_count=0)
    inputs = run.num_inputs
    run.config["ht_threshold"] = 0
    run.config["mass_shift"] = 0
    run.config["bias"] = 0
    run.config["thresholds"] = [1, 16, 256, 4096]
    probes = []
    for index, feature in enumerate(SATURATING):
        probes.append(probe_tree(feature, SATURATE - 1, 1 << (2 * index)))
        probes.append(probe_tree(feature, SATURATE, 1 << (2 * index + 1)))
    run.trees = probes[:run.max_trees]
    run.tree_count = len(run.trees)

    # Crossing kinds: all jets at ET 8191, HT of 65,535 and 65,534, and pair masses of 65,535, 65,536 and 65,280
    wanted = {}
    for b in range(run.crossings):
        kind = b % 6
        if kind == 0:
            for p in range(inputs):
                run.frame(p, b).jets = [Jet(k, PHIS[p], ET_MAX, 1, 255) for k in range(JETS)]
            wanted[b] = {feature: SATURATE for feature in SATURATING}
        elif kind in (1, 2):
            jets = [Jet(k, 4 + (k % 2) * 9, ET_MAX, 0, 9) for k in range(8)] + [Jet(9, 4, 8 - kind, 0, 9)]
            spread(run, b, jets, first=b)
            wanted[b] = {20: SATURATE + 1 - kind}
        else:
            et_a, et_b, deta = {3: (257, 3, 3), 4: (64, 64, 1), 5: (256, 3, 3)}[kind]
            jets = [Jet(5, 6, et_a, 0, 1), Jet(5 + deta, 7, et_b, 0, 2), Jet(0, 12, 1, 0, 3)]
            spread(run, b, jets, first=b)
            wanted[b] = {30: {3: SATURATE, 4: SATURATE, 5: 65280}[kind]}

    # The features must reach the values planned
    for b, values in wanted.items():
        features = estimate_features([run.frame(p, b) for p in range(inputs)], run.config)
        for feature, value in values.items():
            if features[feature] != value:
                raise RuntimeError(f"stimulus: crossing {b} feature {feature} is {features[feature]}, "
                                   f"planned {value}")
    run.checks.append(check_scores())
    run.checks.append(expect_beats({b: {"EMPTY": 0, "BAD_MASK": 0} for b in range(run.crossings)}))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Sparse and empty crossings
# -----------------------------------------------------------------------------
PRESENCE = (25, 26, 28, 29, 5, 6, 7, 24, 27, 30, 31, 22, 9, 10, 11, 1, 2, 3, 13, 14, 15, 17, 18, 19)


@cocotb.test()
async def test_few_and_no_jets(dut):
    """Crossings with no jet at all, one to three jets, jets of ET 0, and every input upstream-empty."""
    run = scenario(dut, "few_and_no_jets", seed=903, crossings=48, skew=24, orbit=24, jet_count=0)
    inputs = run.num_inputs
    run.config["eta_offset"] = [3 * p for p in range(inputs)]
    run.config["ht_threshold"] = 0
    run.config["bias"] = -7
    run.config["thresholds"] = [-7, -6, 0, 1 << 20]
    run.trees = [probe_tree(feature, 0, weight(index)) for index, feature in enumerate(PRESENCE)][:run.max_trees]
    run.tree_count = len(run.trees)
    rng = run.rng
    empty = []
    for b in range(run.crossings):
        kind = b % 8
        if kind in (0, 1):
            continue
        if kind == 7:
            for p in range(inputs):
                run.upstream_empty(p, b)
            empty.append(b)
            continue
        total = {2: 1, 3: 2, 4: 3, 5: 1, 6: 3}[kind]
        jets = [Jet(1 + int(rng.integers(0, RINGS - 1)), 1 + int(rng.integers(0, SECTORS - 1)),
                    int(rng.integers(1, 600)), 1, 1 + int(rng.integers(0, 255))) for _ in range(total)]
        if kind in (5, 6):
            jets[-1].et = 0
        for index, jet in enumerate(jets):
            run.frame(index % inputs, b).jets.append(jet)
        for p in range(inputs):
            frame = run.frame(p, b)
            cells = {(jet.eta, jet.phi) for jet in frame.jets}
            if len(cells) != len(frame.jets):
                frame.jets = frame.jets[:1]
            frame.jets.sort(key=lambda jet: -jet.et)
    full = (1 << inputs) - 1
    fields = {b: {"EMPTY": 1, "BAD_MASK": full, "SCORE": 0, "DECISION": 0} for b in empty}
    fields.update({b: {"EMPTY": 0, "BAD_MASK": 0, "SCORE": -7, "DECISION": 1} for b in range(run.crossings)
                   if b % 8 in (0, 1)})
    run.checks.append(check_scores())
    run.checks.append(expect_beats(fields))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Rings 0 and 13 at the largest offsets
# -----------------------------------------------------------------------------
EDGE_PROBES = ((4, 126), (5, 126), (6, 126), (7, 126), (4, 113), (5, 113), (6, 113), (7, 113), (4, 12), (5, 12),
               (6, 12), (7, 12), (4, 0), (5, 0), (24, 12), (25, 12), (26, 12), (24, 112), (25, 112), (26, 112),
               (30, 0), (31, 0))


@cocotb.test()
async def test_eta_ring_limits(dut):
    """Jets on rings 0 and 13 of every input, at offset 114 and at offset 0, swapped at a marker."""
    run = scenario(dut, "eta_ring_limits", seed=904, crossings=48, skew=30, orbit=24, jet_count=0)
    inputs = run.num_inputs
    first = [ETA_OFFSET_MAX if p % 2 == 0 else 0 for p in range(inputs)]
    second = [0 if p % 2 == 0 else ETA_OFFSET_MAX for p in range(inputs)]
    run.config["eta_offset"] = list(first)
    run.config["ht_threshold"] = 0
    run.config["mass_shift"] = 12
    rng = run.rng
    for b in range(run.crossings):
        for p in range(inputs):
            phis = rng.permutation(SECTORS)
            run.frame(p, b).jets = sorted([Jet(13, int(phis[0]), int(rng.integers(1, ET_MAX + 1)), 1, 200),
                                           Jet(0, int(phis[1]), int(rng.integers(1, ET_MAX + 1)), 0, 100)],
                                          key=lambda jet: -jet.et)
    run.trees = [probe_tree(feature, threshold, weight(index)) for index, (feature, threshold)
                 in enumerate(EDGE_PROBES)][:run.max_trees]
    run.tree_count = len(run.trees)
    run.finalize()
    run.at(run.start(10), *[write(ETA_OFFSET + 4 * p, value, label=f"eta offset {p}")
                            for p, value in enumerate(second)])

    def bank_of(b):
        config = dict(run.config)
        config["eta_offset"] = first if b < 24 else second
        return config

    run.checks.append(check_banks(bank_of, range(run.crossings)))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Ties at one ET and one global position
# -----------------------------------------------------------------------------
SCORE_STEP = 32


@cocotb.test()
async def test_ties_at_one_position(dut):
    """One jet per input at the same ET and global position, found by its SCORE in jets 1 to 4."""
    run = scenario(dut, "ties_at_one_position", seed=905, crossings=48, skew=30, orbit=24)
    inputs = run.num_inputs
    run.config["eta_offset"] = [ETA_OFFSET_MAX - RINGS + 1 + p for p in range(inputs)]
    run.config["ht_threshold"] = 0
    run.config["thresholds"] = [1, 1 << 4, 1 << 8, 1 << 12]
    rng = run.rng
    for b in range(run.crossings):
        et = int(rng.choice([ET_MAX, 0, int(rng.integers(1, ET_MAX))]))
        glob = ETA_OFFSET_MAX - RINGS + inputs + int(rng.integers(0, RINGS - inputs + 1))
        phi = int(rng.integers(0, SECTORS))
        leader = b % 3 == 1 and et < ET_MAX
        for p in range(inputs):
            frame = run.frame(p, b)
            eta = glob - run.config["eta_offset"][p]
            tied = Jet(eta, phi, et, p % 2, SCORE_STEP // 2 + SCORE_STEP * p)
            others = [jet for jet in frame.jets if jet.et < et and (jet.eta, jet.phi) != (eta, phi)]
            if leader and p == inputs - 1:
                others = [Jet((eta + 1) % RINGS, phi, et + 1, 0, 255)]
            position = int(rng.integers(0, len(others) + 1)) if b % 3 == 2 else 0
            jets = others[:JETS - 1]
            jets.insert(min(position, len(jets)), tied)
            frame.jets = jets
    probes = [probe_tree(12 + rank, SCORE_STEP * step, 1 << (4 * rank)) for rank in range(4)
              for step in range(1, inputs)]
    probes += [probe_tree(16 + rank, 0, -(8 << (4 * rank))) for rank in range(4)]
    run.trees = probes[:run.max_trees]
    run.tree_count = len(run.trees)
    if len(probes) > run.max_trees:
        run.notes.append(f"{len(probes) - run.max_trees} tie probes left out for lack of trees")
    run.checks.append(check_scores())
    run.checks.append(expect_beats({b: {"EMPTY": 0, "BAD_MASK": 0} for b in range(run.crossings)}))
    await run_scenario(dut, run)
