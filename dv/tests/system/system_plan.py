# =============================================================================
# system_plan.py : cycle plan of two processors and the classifier
# =============================================================================
import numpy as np

import pjt_bdt_tb.plan as bdt_plan
import pjt_tb.stimulus as jet_plan
from pjt_bdt_tb.stimulus import (ALIGN_DELAY_MAX, BIAS, BIAS_BITS, CONTROL, DECISIONS, HT_THRESHOLD, RESYNC,
                                 THRESHOLD, WINDOW_EARLY, WINDOW_LATE, Frame, Jet, read, register_offsets, write)
from pjt_model import cluster, network_score, patches
from pjt_model.network import BIASES, WEIGHTS

CROSSING = 14
INPUTS = 2
BUILDS = ("cluster", "tag")
ETA_OFFSETS = (0, 14)
DRAIN = 80
SETTLE = 40
FIRST_ACCESS = 8
TAG_JETS = 4

# Setup and two access cycles per register access, back to back
ACCESS_CYCLES = 3

# Cycles from reset release that every receiver needs to be in sync with
# links held valid, plus the widest link skew
HUNT_CYCLES = jet_plan.RESET_CYCLES + 2 + 15 * CROSSING + jet_plan.WINDOW + 30


def convert(op):
    """A jet processor access in the classifier testbench's access form."""
    return write(op.addr, op.data, op.strobe, op.cycle, op.label) if op.write else read(op.addr, op.cycle, op.label)


def network_of(scenario):
    """Weights, biases and shifts of the tag network as the set-up writes them."""
    weights = np.zeros(WEIGHTS, np.int64)
    biases = np.zeros(BIASES, np.int64)
    shifts = (0, 0, 0)
    for op in scenario.setup:
        if jet_plan.TAG_WEIGHT <= op.addr < jet_plan.TAG_WEIGHT + WEIGHTS:
            for lane in range(4):
                weights[op.addr - jet_plan.TAG_WEIGHT + lane] = (op.data >> (8 * lane)) & 0xFF
        elif jet_plan.TAG_BIAS <= op.addr < jet_plan.TAG_BIAS + 4 * BIASES:
            biases[(op.addr - jet_plan.TAG_BIAS) // 4] = op.data & 0xFFFF
        elif op.addr == jet_plan.TAG_SHIFT:
            shifts = (op.data & 0x1F, (op.data >> 8) & 0x1F, (op.data >> 16) & 0x1F)
    return weights, biases, shifts


class SystemPlan:
    """Two jet processors and the classifier locked to one marker.

    Each processor's origin is set so that both scenarios place the lock
    marker in the same cycle. The classifier's trees and thresholds are
    planned on the jets that clustering gives for the planned maps, so that
    they split the crossings of the run.
    """

    def __init__(self, num_engines, name, seed=1, orbit=28, orbits=3, delays=(10, 10), skews=(20, 20),
                 extra=0, tree_count=None, cluster_threshold=None):
        self.name = name
        self.num_engines = num_engines
        self.seed = seed
        self.orbit = orbit
        self.crossings = orbit * orbits
        self.delays = tuple(delays)
        self.extra = extra
        self.rng = np.random.default_rng(seed + 7000)
        self.notes = []

        # Jet processors
        self.processors = [jet_plan.Scenario(build, self.crossings, seed=seed + 100 * build, skew=skews[build],
                                             delay=delays[build], orbit=orbit, name=f"{name}_{BUILDS[build]}")
                           for build in range(INPUTS)]
        for scenario in self.processors:
            assert scenario.delay <= 63, "jet processor alignment delay above 63"

        # Header of crossing n at s(n) + header[p] of the classifier's own timer
        arrival = [delays[p] + jet_plan.HEADER_DELAY[p] for p in range(INPUTS)]
        self.classifier_delay = max(arrival) + WINDOW_LATE + extra
        self.header_offsets = [value - self.classifier_delay for value in arrival]
        assert min(self.header_offsets) >= -WINDOW_EARLY, "inputs skewed beyond the arrival window"
        assert self.classifier_delay <= ALIGN_DELAY_MAX

        # Seed threshold of the cluster build changed at the last orbit
        self.threshold_change = None
        if cluster_threshold is not None and orbits > 1:
            self.threshold_change = ((orbits - 1) * orbit, cluster_threshold)
            self.processors[0].change_config(self.threshold_change[0], threshold=cluster_threshold)

        # Classifier configuration and ensemble
        self.classifier = bdt_plan.Scenario(INPUTS, num_engines, f"{name}_classifier", seed=seed,
                                            crossings=self.crossings, orbit=orbit)
        self.classifier.delay = self.classifier_delay
        self.tree_count = self.classifier.max_trees if tree_count is None else tree_count
        self.plan_classifier()

        # One lock marker for all three blocks
        setups = [len(scenario.setup) for scenario in self.processors] + [len(self.classifier.setup)]
        busy = FIRST_ACCESS + ACCESS_CYCLES * max(setups) + 20
        self.lock_cycle = max(busy, HUNT_CYCLES + max(self.delays))
        for scenario in self.processors:
            scenario.origin = self.lock_cycle - 1 + scenario.delay
            scenario.finalize()
        self.classifier.lock_cycle = self.lock_cycle
        self.plan_changes()
        for scenario in self.processors:
            scenario.finish()
        cluster_markers, tag_markers = (scenario.marker_cycles for scenario in self.processors)
        assert cluster_markers == tag_markers, "processor plans place their markers apart"
        assert min(cluster_markers) == self.lock_cycle

        # Classifier resync after its last crossing starts, then the read-back
        self.classifier_resync = self.start(self.crossings - 1) + 3
        self.classifier_timed.append(write(CONTROL, RESYNC, cycle=self.classifier_resync, label="resync"))
        self.classifier_final = [read(offset, label="read-back") for offset in register_offsets(INPUTS)]
        self.classifier_readback = self.classifier_resync + DRAIN + self.latency() + SETTLE

    # -------------------------------------------------------------------------
    # Classifier plan
    # -------------------------------------------------------------------------
    def planned_frames(self, p):
        """Expected jets of every crossing of processor p, as classifier input frames."""
        scenario = self.processors[p]
        network = network_of(scenario) if p == 1 else None
        frames = {}
        for n in range(self.crossings):
            ecal, hcal = scenario.map(n)
            cfg = scenario.config_of(n)
            found = cluster(ecal[None], hcal[None], cfg["threshold"], cfg["fraction"])
            scores = np.zeros(6, np.int64)
            if network is not None:
                patch = patches(found["ecal"], found["hcal"], found["eta"], found["phi"])[0]
                scores[:TAG_JETS] = network_score(patch[:TAG_JETS], *network)
            jets = [Jet(int(found["eta"][0, k]), int(found["phi"][0, k]), int(found["et"][0, k]),
                        int(found["veto"][0, k]), int(scores[k]) if found["valid"][0, k] else 0)
                    for k in range(6) if found["valid"][0, k]]
            frames[(p, n)] = Frame(self.classifier.bc(n), jets)
        return frames

    def plan_classifier(self):
        plan = self.classifier
        rng = self.rng
        for p in range(INPUTS):
            plan.frames.update(self.planned_frames(p))
        config = plan.config
        config["mask"] = 0
        config["eta_offset"] = list(ETA_OFFSETS)
        config["ht_threshold"] = int(rng.integers(0, 80))
        config["mass_shift"] = int(rng.integers(10, 18))
        config["bias"] = int(rng.integers(-2000, 2001))
        plan.random_trees(self.tree_count)
        self.samples = plan.samples()
        self.scores = np.array([config["bias"] + sum(tree.leaf(row) for tree in plan.trees) for row in self.samples])
        plan.setup = plan.program()
        self.classifier_timed = []

    def plan_changes(self):
        """New bias, thresholds and HT threshold applied at the second orbit, and the seed threshold change."""
        rng = self.rng
        config = dict(self.classifier.config)
        bias = int(rng.integers(-2000, 2001))
        shares = sorted(rng.uniform(0.05, 0.95, DECISIONS))
        scores = self.scores - self.classifier.config["bias"] + bias
        thresholds = [int(np.quantile(scores, share)) for share in shares]
        self.second_config = dict(config, bias=bias, thresholds=thresholds, ht_threshold=int(rng.integers(0, 120)))
        cycle = self.start(self.orbit // 2)
        ops = [write(BIAS, bias & ((1 << BIAS_BITS) - 1), label="bias"),
               write(HT_THRESHOLD, self.second_config["ht_threshold"], label="ht threshold")]
        ops += [write(THRESHOLD + 4 * k, value & 0xFFFFFF, label=f"threshold {k}")
                for k, value in enumerate(thresholds)]
        ops[0].cycle = cycle
        self.classifier_timed.extend(ops)

        if self.threshold_change is not None:
            first, value = self.threshold_change
            scenario = self.processors[0]
            op = jet_plan.ApbOp(True, jet_plan.SEED_THRESHOLD, value, cycle=scenario.start(first - self.orbit // 2),
                                label="seed threshold")
            scenario.timed.append(op)

    # -------------------------------------------------------------------------
    # Classifier timing
    # -------------------------------------------------------------------------
    def start(self, n):
        """Start cycle of crossing n in the classifier."""
        return self.lock_cycle + 1 + self.classifier_delay + CROSSING * n

    def latency(self):
        return bdt_plan.latency(INPUTS, self.num_engines) + self.extra

    def header_cycle(self, p, n):
        return self.start(n) + self.header_offsets[p]

    def epoch(self, n):
        """Epoch of classifier crossing n: every orbit start applies, the lock included."""
        return (n // self.orbit + 1) % 2

    @property
    def processor_readback(self):
        return max(scenario.end_cycle for scenario in self.processors) + DRAIN + SETTLE

    def describe(self):
        plan = self.classifier
        self.notes.append(
            f"lock marker in cycle {self.lock_cycle}, {self.crossings} crossings in orbits of {self.orbit}, "
            f"processor delays {self.delays}, classifier delay {self.classifier_delay}, headers at "
            f"s(n) {self.header_offsets[0]:+d} (cluster) and {self.header_offsets[1]:+d} (tag), "
            f"{len(plan.setup)} classifier set-up accesses, {self.tree_count} trees on {self.num_engines} engines")
        spread = np.quantile(self.scores, [0.0, 0.5, 1.0]).astype(int).tolist()
        self.notes.append(f"planned scores min, median, max {spread}, first thresholds "
                          f"{plan.config['thresholds']}, second {self.second_config['thresholds']}")
        return self.notes


__all__ = ["SystemPlan", "BUILDS", "INPUTS", "DRAIN", "SETTLE", "FIRST_ACCESS", "convert"]
