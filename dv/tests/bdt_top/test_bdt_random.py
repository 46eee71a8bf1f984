# =============================================================================
# test_bdt_random.py : random jets on skewed inputs and full ensembles
# =============================================================================
import cocotb

from common import check_banks, check_latency, intact, expect_beats, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (BIAS, ET_MAX, HT_THRESHOLD, MASS_SHIFT, MASS_TABLE, SECTORS, THRESHOLD, Jet,
                                 estimate_features, probe_tree, write)


def clean_beats(run):
    return expect_beats({b: {"EMPTY": 0, "DISABLED": 0, "BAD_MASK": 0} for b in range(run.crossings)
                         if intact(run, b)})


@cocotb.test()
async def test_random_skewed(dut):
    run = scenario(dut, "random_skewed", seed=101, crossings=60, skew=44, arrival=38, orbit=24, junk=True)
    run.random_config()
    run.random_trees()
    run.finalize()

    # New shadows between markers, applied at the orbit of crossing 48
    rng = run.rng
    run.at(run.start(30) + 3,
           write(HT_THRESHOLD, int(rng.integers(0, 300)), label="ht threshold"),
           write(MASS_SHIFT, int(rng.integers(0, 32)), label="mass shift"),
           write(BIAS, int(rng.integers(-4000, 4000)) & 0x3FFFFF, label="bias"),
           write(THRESHOLD + 8, int(rng.integers(-3000, 3000)) & 0xFFFFFF, label="threshold 2"))
    run.checks.append(check_latency(minimum=run.crossings - 2))
    run.checks.append(clean_beats(run))
    await run_scenario(dut, run)


@cocotb.test()
async def test_random_masked_input(dut):
    run = scenario(dut, "random_masked_input", seed=102, crossings=40, skew=30, arrival=20, orbit=24)
    run.random_config()
    masked = int(run.rng.integers(0, run.num_inputs))
    run.mask_inputs(1 << masked)
    run.random_trees()
    run.checks.append(check_latency(minimum=run.crossings - 2))
    run.checks.append(clean_beats(run))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Mass rounding at both ends of the shift range
# -----------------------------------------------------------------------------
SHIFT_MAX = 31
SATURATE = 65535


def mass_jets(shift):
    """Three jets of input 0 whose pair masses stay below saturation at the shift."""
    if shift == 0:
        return [Jet(2, 4, 64, 0, 1), Jet(3, 4, 64, 0, 2), Jet(2, 7, 5, 0, 3)]
    return [Jet(0, 0, ET_MAX, 0, 1), Jet(13, 9, 8000, 0, 2), Jet(12, 7, 7777, 0, 3)]


def unrounded_mass(jets, pair, shift):
    first, second = jets[0], jets[pair]
    deta = abs(first.eta - second.eta)
    dphi = abs(first.phi - second.phi)
    return (first.et * second.et * MASS_TABLE[deta][min(dphi, SECTORS - dphi)]) >> shift


@cocotb.test()
async def test_mass_shift_ends(dut):
    """Mass features at MASS_SHIFT 0, with no rounding term, then at 31, with a rounding term of 2^30."""
    run = scenario(dut, "mass_shift_ends", seed=103, crossings=48, skew=20, orbit=24, jet_count=0)
    run.config["ht_threshold"] = 0
    run.config["thresholds"] = [1, 2, 4, 8]
    low = dict(run.config, mass_shift=0)
    high = dict(run.config, mass_shift=SHIFT_MAX)
    for b in range(run.crossings):
        run.frame(0, b).jets = mass_jets(0 if b < 24 else SHIFT_MAX)

    # The features must reach the values planned
    frames = [run.frame(p, 0) for p in range(run.num_inputs)]
    low_mass = estimate_features(frames, low)[30:32]
    frames = [run.frame(p, 24) for p in range(run.num_inputs)]
    high_mass = estimate_features(frames, high)[30:32]
    for pair, value in enumerate(high_mass, start=1):
        if value != unrounded_mass(mass_jets(SHIFT_MAX), pair, SHIFT_MAX) + 1:
            raise RuntimeError(f"stimulus: mass {pair} at shift 31 is {value}, not rounded up")
    if max(low_mass) >= SATURATE:
        raise RuntimeError(f"stimulus: masses {low_mass} at shift 0 saturate")

    # Probes at each mass at shift 0 and one below each at shift 31
    run.trees = [probe_tree(30, low_mass[0], 1), probe_tree(31, low_mass[1], 2),
                 probe_tree(30, high_mass[0] - 1, 4), probe_tree(31, high_mass[1] - 1, 8)]
    run.tree_count = len(run.trees)
    run.finalize()
    run.at(run.start(10), write(MASS_SHIFT, SHIFT_MAX, label="mass shift"))

    def bank_of(b):
        return low if b < 24 else high

    run.checks.append(check_banks(bank_of, range(run.crossings)))
    await run_scenario(dut, run)
