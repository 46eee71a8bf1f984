# =============================================================================
# test_bdt_config.py : shadow registers, applies and the table rule
# =============================================================================
import cocotb
import numpy as np

from common import (beat_of, check_banks, expect_beats, expect_responses, expected_score,
                    first_access_cycle, scenario, whole)
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (ALIGN_COUNT, APPLY_HOLD, BIAS, CONTROL, ENABLE, ET_MAX, ETA_OFFSET, ETA_OFFSET_MAX,
                                 FRAMING_COUNT, HT_THRESHOLD, INPUT_MASK, MASS_SHIFT, STATUS, THRESHOLD, TREE_COUNT,
                                 UPSTREAM_COUNT, Jet, Tree, probe_tree, read, tree_address, write)

STATUS_LOCKED = 1 << 0
STATUS_TABLE_IDLE = 1 << 3
STATUS_ENABLE = 1 << 4
STATUS_EPOCH = 1 << 5

# Accesses complete two cycles after their setup cycle
COMPLETE = 2

# Decision thresholds that every score meets and that none does
THRESHOLD_MIN = -(1 << 23)
THRESHOLD_MAX = (1 << 23) - 1


# -----------------------------------------------------------------------------
# Shadow timeline
# -----------------------------------------------------------------------------
class Shadows:
    """Shadow writes by completion cycle, and the bank and epoch each crossing should use."""

    def __init__(self, run):
        self.run = run
        self.writes = []
        self.epochs = {}
        self.banks = {}

    def write(self, cycle, key, value):
        """A write set up in the given cycle; key names a Scenario.config entry, or 'hold'."""
        self.writes.append((cycle + COMPLETE, key, value))

    def op(self, key, value):
        if key == "hold":
            return write(CONTROL, APPLY_HOLD if value else 0, label="apply hold")
        name = key[0] if isinstance(key, tuple) else key
        index = key[1] if isinstance(key, tuple) else 0
        address = {"mask": INPUT_MASK, "ht_threshold": HT_THRESHOLD, "mass_shift": MASS_SHIFT, "enable": ENABLE,
                   "bias": BIAS, "thresholds": THRESHOLD + 4 * index, "eta_offset": ETA_OFFSET + 4 * index}[name]
        masks = {"bias": 0x3FFFFF, "thresholds": 0xFFFFFF}
        return write(address, value & masks.get(name, 0xFFFFFFFF), label=f"{name} {index}")

    def at(self, cycle, key, value):
        self.write(cycle, key, value)
        self.run.at(cycle, self.op(key, value))

    def shadow_at(self, cycle):
        """Shadow values and APPLY_HOLD as they stand in the given cycle."""
        config = {key: list(value) if isinstance(value, list) else value for key, value in self.run.config.items()}
        hold = False
        for complete, key, value in sorted(self.writes, key=lambda entry: entry[0]):
            if complete >= cycle:
                break
            if key == "hold":
                hold = value
            elif isinstance(key, tuple):
                config[key[0]][key[1]] = value
            else:
                config[key] = value
        return config, hold

    def resolve(self):
        """Walk the applies of every orbit start."""
        run = self.run
        bank = {key: list(value) if isinstance(value, list) else value for key, value in run.config.items()}
        epoch = 1
        self.held = []
        for b in range(run.crossings):
            if b % run.orbit == 0 and b:
                shadow, hold = self.shadow_at(run.start(b))
                if hold:
                    self.held.append(b)
                else:
                    bank = shadow
                    epoch ^= 1
            self.banks[b] = bank
            self.epochs[b] = epoch
        return self


def discriminates(shadows, applies):
    """The writes completing one cycle before and in each listed apply cycle change a beat of its orbit.

    Without that, an apply that took a write one cycle early or late would go unseen.
    """

    def check(board):
        run = board.scenario
        errors = []
        for b in applies:
            before = shadows.shadow_at(run.start(b) - 1)[0]
            after = shadows.shadow_at(run.start(b) + 1)[0]
            changed = 0
            for crossing in range(b, min(b + run.orbit, run.crossings)):
                outcomes = []
                for config in (before, after):
                    if not whole(run, crossing, config["mask"]) or not config["enable"]:
                        outcomes.append((config["mask"], config["enable"]))
                    else:
                        outcomes.append((config["mask"], 1) + expected_score(run, crossing, config)[:2])
                changed += outcomes[0] != outcomes[1]
            if not changed:
                errors.append(f"stimulus: the writes at the apply of crossing {b} change no beat of its orbit")
        return errors

    return check


def expect_status(table):
    """STATUS fields read by planned reads, as (op, {bit: value})."""

    def check(board):
        errors = []
        for op, fields in table:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
                continue
            for name, (bit, value) in fields.items():
                if bool(access.prdata & bit) != bool(value):
                    errors.append(f"STATUS {access.prdata:#x} read from cycle {first_access_cycle(op)} "
                                  f"({op.label}): {name} expected {value}")
        return errors

    return check


def sensitive_trees(run, features, weight=700):
    """Put probes on the features that the shadows move, split at their median."""
    samples = run.samples()
    for index, feature in enumerate(features):
        threshold = int(np.median(samples[:, feature]))
        run.trees[index] = probe_tree(feature, threshold, weight + 37 * index)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_shadow_apply_edges(dut):
    """Every shadow written one cycle before and in the apply cycle, then APPLY_HOLD at its edges."""
    inputs = len(dut.in_valid)
    keys = ["mask", "ht_threshold", "mass_shift", "enable", "bias"] + [("thresholds", k) for k in range(4)] + \
        [("eta_offset", p) for p in range(inputs)]
    orbit = 12
    holds = 6
    crossings = orbit * (2 * len(keys) + holds + 2)
    run = scenario(dut, "shadow_apply_edges", seed=801, crossings=crossings, skew=24, orbit=orbit)
    run.random_config()
    run.config["ht_threshold"] = 60
    run.config["mass_shift"] = 6

    # Around the applies of ETA_OFFSET[p], input p holds jet 1 so that its offset is seen
    for j, key in enumerate(keys):
        if isinstance(key, tuple) and key[0] == "eta_offset":
            for b in range(orbit * (2 * j + 1), orbit * (2 * j + 3)):
                frame = run.frame(key[1], b)
                if frame.jets:
                    frame.jets[0].et = ET_MAX
                else:
                    frame.jets = [Jet(7, 9, ET_MAX)]
    run.random_trees()
    sensitive_trees(run, (4, 5, 6, 7, 24, 25, 26, 20, 22, 30))
    run.finalize()
    rng = run.rng
    shadows = Shadows(run)

    # Register j: a value included by apply 2j + 1, then one completing in the cycle of apply 2j + 2
    current = {key: (run.config[key[0]][key[1]] if isinstance(key, tuple) else run.config[key]) for key in keys}
    for j, key in enumerate(keys):
        name = key[0] if isinstance(key, tuple) else key
        for case in range(2):
            b = orbit * (2 * j + 1 + case)
            if name == "enable":
                value = 1 - current[key]
            elif name == "mask":
                value = 1 << (case + 1) % inputs if current[key] == 0 else 0
            elif name == "ht_threshold":
                value = int(rng.integers(0, 300)) if case else 3000
            elif name == "mass_shift":
                value = 0 if case else 31
            elif name == "bias":
                value = int(rng.integers(-4000, 4001))
            elif name == "thresholds":
                value = THRESHOLD_MAX if (key[1] < 2) != bool(case) else THRESHOLD_MIN
            else:
                value = ETA_OFFSET_MAX if current[key] < ETA_OFFSET_MAX // 2 else 0
            current[key] = value
            shadows.at(run.start(b) - 3 + case, key, value)

    # Hold set one cycle before an apply, kept over the next, cleared in the apply cycle, and set in an apply cycle
    first = orbit * (2 * len(keys) + 1)
    shadows.at(run.start(first - orbit) + 20, "bias", int(rng.integers(-4000, 4001)))
    shadows.at(run.start(first) - 3, "hold", True)
    shadows.at(run.start(first) + 20, ("thresholds", 1), int(rng.integers(-6000, 6001)))
    shadows.at(run.start(first + orbit) - 2, "hold", False)
    shadows.at(run.start(first + 2 * orbit) + 20, "mask", 0)
    shadows.at(run.start(first + 3 * orbit) - 2, "hold", True)
    shadows.at(run.start(first + 3 * orbit) + 20, "bias", int(rng.integers(-4000, 4001)))
    shadows.at(run.start(first + 5 * orbit) + 20, "hold", False)
    shadows.resolve()
    expected_held = [first, first + orbit, first + 4 * orbit, first + 5 * orbit]
    if shadows.held != expected_held:
        raise RuntimeError(f"stimulus: holds at crossings {shadows.held}, planned {expected_held}")

    starts = {b: {"ORBIT_START": int(b % orbit == 0), "BC": run.bc(b)} for b in range(run.crossings)}
    run.checks.append(check_banks(shadows.banks.get, range(run.crossings), shadows.epochs.get))
    run.checks.append(expect_beats(starts))
    run.checks.append(discriminates(shadows, [orbit * (1 + j) for j in range(2 * len(keys))]))
    await run_scenario(dut, run)


@cocotb.test()
async def test_enable_switch_in_flight(dut):
    """ENABLE cleared and set at markers while the crossings of the old epoch are still in the pipeline."""
    run = scenario(dut, "enable_switch_in_flight", seed=802, crossings=104, skew=30, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    shadows = Shadows(run)
    shadows.at(run.start(10), "enable", 0)
    shadows.at(run.start(30), "enable", 1)
    shadows.at(run.start(30) + 3, "bias", run.config["bias"] + 1234)
    shadows.at(run.start(60), "hold", True)
    shadows.at(run.start(60) + 3, "enable", 0)
    shadows.at(run.start(74), "hold", False)
    shadows.resolve()

    # STATUS in and around the apply cycles
    reads = []

    def status(cycle, label, epoch, enable):
        op = read(STATUS, label=label)
        run.at(cycle - 1, op)
        reads.append((op, {"EPOCH": (STATUS_EPOCH, epoch), "ENABLE": (STATUS_ENABLE, enable),
                           "LOCKED": (STATUS_LOCKED, 1)}))

    status(run.start(24), "apply 24", 0, 0)
    status(run.start(48) - 1, "before apply 48", 0, 0)
    status(run.start(48) + 2, "after apply 48", 1, 1)
    status(run.start(72), "held apply 72", 1, 1)
    status(run.start(96), "apply 96", 0, 0)

    def in_flight(board):
        """The enabled crossings just before the disabling apply leave the pipeline after it."""
        found = beat_of(board, 23)
        if found is None or found[0] <= run.start(24):
            return [f"stimulus: crossing 23 beat {found} not after the apply in cycle {run.start(24)}"]
        return []

    disabled = {b: {"DISABLED": int(24 <= b < 48 or b >= 96)} for b in range(run.crossings)}
    run.checks.append(expect_beats(disabled))
    run.checks.append(check_banks(shadows.banks.get, range(run.crossings), shadows.epochs.get))
    run.checks.append(expect_status(reads))
    run.checks.append(in_flight)
    await run_scenario(dut, run)


@cocotb.test()
async def test_table_access_edges(dut):
    """Table and TREE_COUNT accesses while not idle, in apply cycles and after ENABLE, then read back."""
    run = scenario(dut, "table_access_edges", seed=803, crossings=88, skew=20, orbit=16)
    run.random_config()
    run.random_trees()
    run.finalize()
    rng = run.rng
    last = run.max_trees - 1
    table = []

    def group(cycle, *entries):
        run.at(cycle, *[op for op, _, _ in entries])
        table.extend(entries)

    # Enabled: refused, then ENABLE cleared in the shadow
    group(run.start(2),
          (write(tree_address(0, 0), 0x1F0000, label="enabled"), 1, None),
          (write(TREE_COUNT, 1, label="enabled"), 1, None),
          (read(tree_address(last, 31), label="enabled"), 1, 0),
          (read(TREE_COUNT, label="enabled"), 0, run.max_trees),
          (write(ENABLE, 0, label="disable"), 0, None),
          (write(tree_address(0, 1), 0x1F0000, label="shadow clear"), 1, None))

    # The apply of crossing 16 clears one bank, the one of crossing 32 the other
    group(run.start(18), (write(tree_address(1, 16), 0x7777, label="one bank"), 1, None),
          (read(tree_address(1, 16), label="one bank"), 1, 0))
    group(run.start(32) - 1, (write(tree_address(1, 17), 0x1111, label="apply 32"), 1, None),
          (write(tree_address(1, 18), 0x2222, label="after apply 32"), 0, None),
          (read(tree_address(1, 17), label="after apply 32"), 0, run.trees[1].leaves[1] & 0xFFFF))

    # Idle: new leaves and TREE_COUNT, then ENABLE, after which every table access is refused
    trees = list(run.trees)
    trees[last] = Tree(trees[last].nodes, [int(value) for value in rng.integers(-2000, 2000, 16)])
    trees[0] = Tree(trees[0].nodes, [int(value) for value in rng.integers(-2000, 2000, 2)] + trees[0].leaves[2:])
    writes = run.table_writes([trees[last]], first=last)
    writes += [write(tree_address(0, 16 + index), trees[0].leaves[index] & 0xFFFF, label="idle") for index in (0, 1)]
    entries = [(op, 0, None) for op in writes]
    entries += [(write(TREE_COUNT, last, label="idle"), 0, None),
                (read(TREE_COUNT, label="idle"), 0, last),
                (read(tree_address(last, 20), label="idle"), 0, trees[last].leaves[4] & 0xFFFF),
                (write(ENABLE, 1, label="enable"), 0, None),
                (write(tree_address(0, 16), 0x0ABC, label="after enable"), 1, None),
                (write(TREE_COUNT, 3, label="after enable"), 1, None),
                (read(tree_address(0, 16), label="after enable"), 1, 0),
                (read(TREE_COUNT, label="after enable"), 0, last)]
    group(run.start(32) + 12, *entries)

    # Enabled with the new table from crossing 48, cleared again for the applies of 64 and 80
    group(run.start(48) - 1, (write(tree_address(0, 17), 0x0DEF, label="apply 48"), 1, None))
    group(run.start(50), (write(ENABLE, 0, label="disable"), 0, None))
    group(run.start(80) - 1, (write(TREE_COUNT, 2, label="apply 80"), 1, None),
          (read(TREE_COUNT, label="after apply 80"), 0, last),
          (read(tree_address(0, 16), label="after apply 80"), 0, trees[0].leaves[0] & 0xFFFF),
          (read(tree_address(0, 17), label="after apply 80"), 0, trees[0].leaves[1] & 0xFFFF),
          (read(tree_address(1, 16), label="after apply 80"), 0, run.trees[1].leaves[0] & 0xFFFF),
          (read(tree_address(1, 18), label="after apply 80"), 0, 0x2222),
          (read(tree_address(0, 0), label="after apply 80"), 0, None),
          (read(STATUS, label="after apply 80"), 0, None))

    status = table[-1][0]

    def idle_after(board):
        access = status.access
        if access is None or access.prdata is None or not access.prdata & STATUS_TABLE_IDLE:
            return [f"{status}: TABLE_IDLE clear after two applies with ENABLE clear"]
        return []

    # Crossings 48 to 63 use the new leaves and TREE_COUNT
    new_trees = list(trees)
    new_trees[1] = Tree(run.trees[1].nodes, list(run.trees[1].leaves))
    new_trees[1].leaves[2] = 0x2222 - 0x10000 if 0x2222 & 0x8000 else 0x2222

    def scored(board):
        errors = []
        for b in range(48, 64):
            found = beat_of(board, b)
            if found is None or not whole(run, b, run.config["mask"]):
                continue
            saved = run.trees, run.tree_count
            run.trees, run.tree_count = new_trees, last
            score, decision, _ = expected_score(run, b, run.config)
            run.trees, run.tree_count = saved
            if (found[1]["SCORE"], found[1]["DECISION"]) != (score, decision):
                errors.append(f"crossing {b}: SCORE {found[1]['SCORE']} DECISION {found[1]['DECISION']:#x}, "
                              f"expected {score} {decision:#x} from the new table")
        return errors[:8]

    disabled = {b: {"DISABLED": int(16 <= b < 48 or b >= 64)} for b in range(run.crossings)}
    run.checks.append(expect_responses(table))
    run.checks.append(idle_after)
    run.checks.append(expect_beats(disabled))
    run.checks.append(scored)
    await run_scenario(dut, run)


@cocotb.test()
async def test_mask_change_with_errors(dut):
    """Errors on an input on both sides of the markers that mask and unmask it."""
    run = scenario(dut, "mask_change_with_errors", seed=804, crossings=60, skew=24, orbit=24)
    run.random_config()
    run.random_trees()
    inputs = run.num_inputs
    q = inputs - 1
    r = 0
    run.drop(q, 22)
    run.run_length(q, 23, 6)
    run.drop(q, 24)
    run.drop(r, 24)
    run.upstream_empty(q, 25)
    run.drop(q, 47)
    run.drop(q, 48)
    run.run_length(q, 49, 8)
    run.finalize()
    shadows = Shadows(run)
    shadows.at(run.start(10), "mask", 1 << q)
    shadows.at(run.start(30), "mask", 0)
    shadows.resolve()

    bad = {22: 1 << q, 23: 1 << q, 24: (1 << q) | (1 << r), 25: 1 << q, 47: 1 << q, 48: 1 << q, 49: 1 << q}
    table = {}
    for b in range(run.crossings):
        mask = shadows.banks[b]["mask"]
        empty = int(bool(bad.get(b, 0) & ~mask))
        fields = {"BAD_MASK": bad.get(b, 0), "EMPTY": empty, "INPUT_MASK": mask}
        if empty:
            fields.update({"SCORE": 0, "DECISION": 0})
        table[b] = fields
    run.checks.append(expect_beats(table))
    run.checks.append(check_banks(shadows.banks.get, range(run.crossings), shadows.epochs.get))

    # Counters before the crossings past the plan add alignment errors
    counts = [(read(ALIGN_COUNT + 4 * q, label="counts"), 0, 4), (read(UPSTREAM_COUNT + 4 * q, label="counts"), 0, 1),
              (read(FRAMING_COUNT + 4 * q, label="counts"), 0, 2), (read(ALIGN_COUNT + 4 * r, label="counts"), 0, 1)]
    run.at(run.start(56), *[op for op, _, _ in counts])
    run.checks.append(expect_responses(counts))
    await run_scenario(dut, run)


@cocotb.test()
async def test_eta_offset_limit(dut):
    """ETA_OFFSET of 114 takes jets at ring 13 to global eta 127, and 115 is refused."""
    run = scenario(dut, "eta_offset_limit", seed=805, crossings=60, skew=16, orbit=24)
    run.random_config()
    inputs = run.num_inputs
    run.config["eta_offset"][0] = ETA_OFFSET_MAX
    run.config["ht_threshold"] = 0
    rng = run.rng
    for b in range(run.crossings):
        for p in (0, 1):
            frame = run.frame(p, b)
            top = Jet(13, int(rng.integers(0, 18)), int(rng.integers(3000, 8192)), 1, int(rng.integers(0, 256)))
            low = Jet(0, int(rng.integers(0, 18)), int(rng.integers(2000, 3000)), 0, int(rng.integers(0, 256)))
            others = [jet for jet in frame.jets if jet.eta not in (0, 13)][:4]
            frame.jets = sorted([top, low] + others, key=lambda jet: -jet.et)
    probes = [(4, 126), (5, 126), (6, 126), (4, 113), (5, 113), (6, 113), (7, 113), (24, 12), (25, 12), (26, 100)]
    run.trees = [probe_tree(feature, threshold, 1 << index) for index, (feature, threshold) in enumerate(probes)]
    run.trees = run.trees[:run.max_trees]
    run.tree_count = len(run.trees)
    run.finalize()
    shadows = Shadows(run)
    table = []
    ops = [(write(ETA_OFFSET + 4, ETA_OFFSET_MAX, label="limit"), 0, None),
           (write(ETA_OFFSET, ETA_OFFSET_MAX + 1, label="past limit"), 1, None),
           (write(ETA_OFFSET + 4 * (inputs - 1), 127, label="past limit"), 1, None),
           (read(ETA_OFFSET, label="kept"), 0, ETA_OFFSET_MAX),
           (read(ETA_OFFSET + 4 * (inputs - 1), label="kept"), 0, None),
           (read(ETA_OFFSET + 4, label="limit"), 0, ETA_OFFSET_MAX)]
    run.at(run.start(10), *[op for op, _, _ in ops])
    table += ops
    shadows.write(run.start(10), ("eta_offset", 1), ETA_OFFSET_MAX)
    shadows.resolve()
    run.checks.append(expect_responses(table))
    run.checks.append(check_banks(shadows.banks.get, range(run.crossings), shadows.epochs.get))
    await run_scenario(dut, run)
