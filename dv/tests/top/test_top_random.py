# =============================================================================
# test_top_random.py : long random runs with skewed links
# =============================================================================
import os

import cocotb
import numpy as np

from common import scenario
from pjt_model import patches
from pjt_model.block import TAG_JETS
from pjt_model.network import WEIGHTS, conv_accumulators, unpack_weights
from pjt_tb import run_scenario
from pjt_tb.agents import resolve
from pjt_tb.stimulus import CROSSING, LATENCY, RINGS, SECTORS

CROSSINGS = 2000
MACS = 256
BUSY_TARGET = 0.85

# Crossings at each end of the run left out of the per-period check
RAMP = 6


def no_drops(board):
    errors = []
    lengths = {0: 23, 1: 47}
    if len(board.latencies) != 1:
        errors.append(f"latency not constant: {sorted(board.latencies)}")
    elif min(board.latencies) > {0: 24, 1: 49}[board.scenario.tag_build]:
        errors.append(f"latency {min(board.latencies)} above the limit")
    board.notes.append(f"measured latency {sorted(board.latencies)} cycles, specified "
                       f"{lengths[board.scenario.tag_build]}")
    return errors


# -----------------------------------------------------------------------------
# MAC array probe
# -----------------------------------------------------------------------------
def macs_per_crossing():
    """Network multiply-accumulates of one crossing, from the model's layer shapes."""
    zeros = np.zeros((1, RINGS, SECTORS), np.int64)
    patch = patches(zeros, zeros, np.zeros((1, 1), np.int64), np.zeros((1, 1), np.int64))[0, 0]
    conv, dense, output = unpack_weights(np.zeros(WEIGHTS, np.int64))
    conv_outputs = conv_accumulators(patch, np.zeros(WEIGHTS, np.int64)).size
    per_jet = conv_outputs * int(np.prod(conv.shape[1:])) + dense.size + output.size
    return per_jet * TAG_JETS


class MacProbe:
    """Enabled MACs in every cycle, sampled with the output pins."""

    def __init__(self, dut):
        self.enable = dut.g_tag.u_tag.mac_enable
        self.counts = {}

    def __call__(self, cycle):
        self.counts[cycle] = resolve(self.enable).bit_count()

    def check(self, board):
        run = board.scenario
        per_crossing = macs_per_crossing()
        crossings = len(board.frames)
        errors = []
        if crossings < CROSSINGS // 2:
            return [f"MAC probe: only {crossings} frames"]
        width = len(self.enable.value)
        if width != MACS:
            errors.append(f"MAC probe: enable vector of {width} bits, expected {MACS}")

        # Every crossing period in steady streaming
        wrong = []
        for n in range(RAMP, crossings - RAMP):
            start = run.start(n)
            issued = sum(self.counts.get(cycle, 0) for cycle in range(start, start + CROSSING))
            if issued != per_crossing:
                wrong.append((n, issued))
        if wrong:
            errors.append(f"MAC probe: {len(wrong)} crossing periods without {per_crossing} MACs, "
                          f"first {wrong[:8]}")

        # Whole run
        total = sum(self.counts.values())
        if total != per_crossing * crossings:
            errors.append(f"MAC probe: {total} MACs over the run, {per_crossing} x {crossings} crossings "
                          f"gives {per_crossing * crossings}")
        busy = total / (MACS * CROSSING * crossings)
        line = f"MAC busy: {100 * busy:.1f} % of MAC-clocks over {crossings} crossings"
        board.notes.append(line)
        board.notes.append(f"MAC probe: {crossings - 2 * RAMP} steady crossing periods checked, "
                           f"{len(wrong)} wrong, {per_crossing} MACs per crossing")
        results = os.environ.get("COCOTB_RESULTS_FILE")
        if results:
            with open(os.path.join(os.path.dirname(results), "mac_busy.txt"), "w") as handle:
                handle.write(line + "\n")
        if busy < BUSY_TARGET:
            errors.append(f"{line}, below the required {100 * BUSY_TARGET:.0f} %")
        return errors


async def random_run(dut, seed, faults, mac_probe=False):
    run = scenario(dut, f"random_{seed}", crossings=CROSSINGS, seed=seed, skew=42, orbit=36)
    rng = np.random.default_rng(seed + 1000)
    for _ in range(faults):
        n = int(rng.integers(1, CROSSINGS - 2))
        link = int(rng.integers(0, 18))
        kind = rng.integers(0, 3)
        if kind == 0:
            run.corrupt(link, n)
        elif kind == 1:
            run.lose(link, n, [int(rng.integers(0, 14))])
        else:
            run.wrong_bc(link, n, int(rng.integers(0, 4096)))
    run.checks.append(no_drops)
    if mac_probe and run.tag_build:
        probe = MacProbe(dut)
        run.probes = [probe]
        run.checks.append(probe.check)
    board = await run_scenario(dut, run)
    dut._log.info(f"latency {sorted(board.latencies)} (specified {LATENCY[run.tag_build]})")


@cocotb.test()
async def test_random_clean(dut):
    await random_run(dut, 11, 0, mac_probe=True)
