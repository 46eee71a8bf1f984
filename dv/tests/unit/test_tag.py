# =============================================================================
# test_tag.py : tagger unit test against the NumPy reference
# =============================================================================
"""Map and tagger driven with ring streams and sort records, scored against
the reference network of the specification."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tag_reference as ref

RINGS = 14
SECTORS = 18
JETS = 6
TAG_JETS = 4
JET_BITS = 23
BANK_BITS = 159
PERIOD = 14
MACS = 256
OPS_PER_CROSSING = 3184
MAP_WRITE_OFFSET = 5
SORT_OFFSET = 27
SCORE_DEADLINE = 51
HOLD_WINDOW = 48


# -----------------------------------------------------------------------------
# Field packing
# -----------------------------------------------------------------------------
def pack_top(bc, epoch, jets):
    value = ((bc << 2) | epoch) << (JETS * JET_BITS)
    for index, (valid, eta, phi) in enumerate(jets):
        record = (valid << 22) | (eta << 18) | (phi << 13) | 0x100
        value |= record << (index * JET_BITS)
    return value


def pack_bank(biases, shifts):
    value = int(biases[8]) & 0xFFFF
    for o in range(4):
        value |= (int(biases[4 + o]) & 0xFFFF) << (16 + 16 * o)
        value |= (int(biases[o]) & 0xFFFF) << (80 + 16 * o)
    value |= shifts[2] << 144
    value |= shifts[1] << 149
    value |= shifts[0] << 154
    return value


def pack_weights(weights):
    value = 0
    for index, weight in enumerate(weights):
        value |= (int(weight) & 0xFF) << (8 * index)
    return value


def pack_ring(region_map, ring):
    value = 0
    for sector in range(SECTORS):
        ecal = int(region_map[0, ring, sector])
        hcal = int(region_map[1, ring, sector])
        value |= ((hcal << 8) | ecal) << (16 * sector)
    return value


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Parameters:
    """One epoch's weights, biases and shifts."""

    def __init__(self, rng, shifts):
        self.weights = rng.integers(-128, 128, ref.WEIGHTS)
        self.biases = rng.integers(-4000, 4000, 9)
        self.shifts = shifts


class Crossing:
    def __init__(self, rng, index, start, epoch, edge=False):
        self.index = index
        self.start = start
        self.bc = index % 4096
        self.epoch = epoch
        density = rng.random()
        region_map = rng.integers(0, 256, (2, RINGS, SECTORS))
        region_map[rng.random((2, RINGS, SECTORS)) < density] = 0
        self.map = region_map
        self.jets = []
        for _ in range(JETS):
            valid = int(rng.random() < 0.8)
            eta = int(rng.integers(0, RINGS))
            phi = int(rng.integers(0, SECTORS))
            if edge:
                eta = int(rng.choice([0, 1, 12, 13]))
                phi = int(rng.choice([0, 1, 16, 17]))
            self.jets.append((valid, eta, phi))
        self.params = None

    def expected(self):
        p = self.params
        return ref.score_jets(self.map, self.jets, p.weights, p.biases, p.shifts)


def build_plan(rng):
    """Crossings with two epoch changes, a gap and a restart."""
    normal = [Parameters(rng, (8, 8, 5)), Parameters(rng, (9, 7, 6)),
              Parameters(rng, (7, 9, 4)), Parameters(rng, (0, 23, 31))]
    normal[3].biases = rng.integers(-40, 40, 9)
    reset_params = Parameters(rng, (0, 0, 0))
    reset_params.weights[:] = 0
    reset_params.biases[:] = 0
    crossings = []
    start = 20
    segments = [
        # (count, epoch, parameter set, gap before the segment); the first
        # segment runs in the reset epoch, before any apply, on the reset
        # values of every parameter whatever the shadows hold
        (4, 0, None, 0),
        (12, 1, 0, 0),
        (10, 0, 1, 0),
        (8, 1, 2, 0),
        (6, 0, 3, 40),
        (6, 1, 0, 23),
    ]
    epoch_starts = []
    for count, epoch, params, gap in segments:
        start += gap
        chosen = reset_params if params is None else normal[params]
        if params is not None:
            epoch_starts.append((len(crossings), chosen))
        for _ in range(count):
            index = len(crossings)
            crossing = Crossing(rng, index, start, epoch, edge=(index % 5 == 3))
            crossing.params = chosen
            crossings.append(crossing)
            start += PERIOD
    return crossings, epoch_starts


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def tag_scores_match_reference(dut):
    """Scores, their cycles and hold, weight loads and MAC busy figure."""
    rng = np.random.default_rng(int(cocotb.RANDOM_SEED) if hasattr(cocotb, "RANDOM_SEED") else 7)
    crossings, epoch_starts = build_plan(rng)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    dut.rst_n.value = 0
    dut.map_valid.value = 0
    dut.map_ring.value = 0
    dut.map_bc.value = 0
    dut.map_epoch.value = 0
    dut.map_regions.value = 0
    dut.sort_valid.value = 0
    dut.sort_top.value = 0
    dut.weights.value = pack_weights(rng.integers(-128, 128, ref.WEIGHTS))
    dut.banks.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    map_events = {}
    sort_events = {}
    for crossing in crossings:
        for ring in range(RINGS):
            map_events[crossing.start + ring + MAP_WRITE_OFFSET] = (crossing, ring)
        sort_events[crossing.start + SORT_OFFSET] = crossing

    # Shadow and bank updates: an epoch's bank and weights are in place
    # before its first crossing starts; the weights are scrambled as soon as
    # the output layer reports its load, which the hold window allows.
    shadow_events = {}
    bank_values = [0, 0]
    first_crossings = set()
    for first, params in epoch_starts:
        crossing = crossings[first]
        shadow_events[crossing.start - 3] = (crossing.epoch, params)
        first_crossings.add(first)

    end = crossings[-1].start + 80
    pulses = {j: [] for j in range(TAG_JETS)}
    loads = []
    ops_per_cycle = {}
    scramble_pending = False
    held_score = None
    score_moves = []

    for cycle in range(end):
        await FallingEdge(dut.clk)
        # outputs of this cycle
        score_valid = int(dut.score_valid.value)
        score_word = int(dut.score.value) if score_valid else 0
        for j in range(TAG_JETS):
            if score_valid >> j & 1:
                pulses[j].append((cycle, score_word >> (8 * j) & 0xFF))
        # The score register loads only for a pulse, so the port holds
        # the last score until the next one.
        if score_valid:
            held_score = score_word
        elif held_score is not None:
            idle_word = dut.score.value
            if not idle_word.is_resolvable or int(idle_word) != held_score:
                score_moves.append(cycle)
        if int(dut.weights_loaded.value):
            loads.append(cycle)
            scramble_pending = True
        ops_per_cycle[cycle] = int(dut.mac_ops.value)

        # inputs of this cycle
        if scramble_pending:
            dut.weights.value = pack_weights(rng.integers(-128, 128, ref.WEIGHTS))
            scramble_pending = False
        if cycle in shadow_events:
            epoch, params = shadow_events[cycle]
            bank_values[epoch] = pack_bank(params.biases, params.shifts)
            dut.banks.value = (bank_values[1] << BANK_BITS) | bank_values[0]
            dut.weights.value = pack_weights(params.weights)
        if cycle in map_events:
            crossing, ring = map_events[cycle]
            dut.map_valid.value = 1
            dut.map_ring.value = ring
            dut.map_bc.value = crossing.bc
            dut.map_epoch.value = crossing.epoch
            dut.map_regions.value = pack_ring(crossing.map, ring)
        else:
            dut.map_valid.value = 0
        if cycle in sort_events:
            crossing = sort_events[cycle]
            dut.sort_valid.value = 1
            dut.sort_top.value = pack_top(crossing.bc, crossing.epoch, crossing.jets)
        else:
            dut.sort_valid.value = 0

    failures = []

    # scores and their cycles
    offsets = {j: set() for j in range(TAG_JETS)}
    nonzero = 0
    for j in range(TAG_JETS):
        if len(pulses[j]) != len(crossings):
            failures.append(f"jet {j}: {len(pulses[j])} pulses for {len(crossings)} crossings")
        for crossing, (cycle, score) in zip(crossings, pulses[j]):
            expected = crossing.expected()[j]
            offset = cycle - crossing.start
            offsets[j].add(offset)
            nonzero += score != 0
            if score != expected:
                failures.append(f"crossing {crossing.index} jet {j}: score {score}, "
                                f"expected {expected}")
            if offset > SCORE_DEADLINE + j:
                failures.append(f"crossing {crossing.index} jet {j}: pulse at s+{offset}")
    for j in range(TAG_JETS):
        dut._log.info("jet %d score pulse at s(b) + %s", j, sorted(offsets[j]))
    dut._log.info("%d of %d scores nonzero", nonzero, TAG_JETS * len(crossings))

    # score port between pulses
    if score_moves:
        failures.append(f"score changed between pulses in {len(score_moves)} cycles, "
                        f"first at cycle {score_moves[0]}")

    # weight loads: one for each epoch's first crossing, inside the window
    if len(loads) != len(first_crossings):
        failures.append(f"{len(loads)} weight loads for {len(first_crossings)} epoch starts")
    for load, first in zip(loads, sorted(first_crossings)):
        delay = load - crossings[first].start
        dut._log.info("weights loaded for crossing %d at s + %d", first, delay)
        if delay > HOLD_WINDOW or delay < 0:
            failures.append(f"weight load for crossing {first} at s + {delay}")

    # MAC operations: all of them, and the busy fraction while streaming
    total = sum(ops_per_cycle.values())
    if total != OPS_PER_CROSSING * len(crossings):
        failures.append(f"{total} MAC operations for {len(crossings)} crossings")
    window_start = crossings[2].start + SORT_OFFSET
    window_end = crossings[10].start + SORT_OFFSET
    busy = sum(ops_per_cycle[c] for c in range(window_start, window_end))
    fraction = busy / (MACS * (window_end - window_start))
    dut._log.info("MAC busy %.4f while streaming", fraction)
    if fraction < 0.85:
        failures.append(f"MAC busy {fraction:.4f}")

    for failure in failures[:40]:
        dut._log.error(failure)
    assert not failures, f"{len(failures)} failures"
