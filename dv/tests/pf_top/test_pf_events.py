# =============================================================================
# test_pf_events.py : synthetic showers and corner-case event content
# =============================================================================
from dataclasses import replace

import cocotb
import numpy as np
from pjt_model.cluster import cluster
from pjt_pf_model.frames import Jet, Track
from pjt_tb.maps import MapMaker

from common import candidate_mix, check_final, expect_empty, scenario
from pjt_pf_tb import run_scenario
from pjt_pf_tb.stimulus import (ETA_OFFSET_MAX, JETS, PHI_FINE, PT_MAX, TRACKS, WEIGHT_ONE, WEIGHTS, Z0_MAX, Z0_MIN,
                                Event, absent_jet, absent_track, reset_config)

PUPPI_SUM_MAX = (1 << 32) - 1
TRACK_SUM_MAX = (1 << 14) - 1

# Jet processor clustering of the synthetic maps
SEED_THRESHOLD = 6
VETO_FRACTION = 128

CUTS = {"quality_min": 2, "pt_min": 3, "vertex_pt_cap": 100, "vertex_min": 40, "dz_max": 20, "dr2_link": 64,
        "calo_scale": 128, "neutral_min": 1, "dr2_puppi": 200, "dr2_min": 1, "puppi_pt_cap": 255,
        "alpha_offset": 100, "puppi_min": 1}


def event_config(num_calo, num_track):
    """Weight 256 for small PUPPI sums, 0 for large ones, and the last input at the top of eta."""
    config = reset_config(num_calo, num_track)
    config.update(CUTS)
    config["weight"] = [WEIGHT_ONE] + [WEIGHT_ONE - 4 * i for i in range(1, WEIGHTS - 1)] + [0]
    if num_calo > 1:
        config["eta_offset"][num_calo - 1] = ETA_OFFSET_MAX
    return config


class Builder:
    """Crossings of one kind each, with clusters placed on the inputs and tracks on the links."""

    def __init__(self, run):
        self.run = run
        self.rng = run.rng
        self.maps = MapMaker(int(run.rng.integers(0, 1 << 30)))
        self.offsets = run.config["eta_offset"]

    def empty(self):
        jets = [[absent_jet() for _ in range(JETS)] for _ in range(self.run.num_calo)]
        tracks = [[absent_track() for _ in range(TRACKS)] for _ in range(self.run.num_track)]
        return jets, tracks

    def centre(self, p, jet):
        return 8 * (jet.eta + self.offsets[p]) + 4, 8 * jet.phi + 4

    def spread(self, tracks, items):
        """Tracks dealt over the links in turn, at most 12 each."""
        slots = [(t, k) for k in range(TRACKS) for t in range(self.run.num_track)]
        for (t, k), track in zip(slots, items):
            tracks[t][k] = track

    def track(self, pt, eta, phi, z0, quality=7):
        return Track(True, int(pt), int(np.clip(eta, 0, 1023)), int(phi) % PHI_FINE, int(np.clip(z0, Z0_MIN, Z0_MAX)),
                     int(self.rng.integers(0, 2)), quality)

    # -------------------------------------------------------------------------
    # Showers from region maps
    # -------------------------------------------------------------------------
    def showers(self, two_prong):
        jets, tracks = self.empty()
        primary = int(self.rng.integers(-300, 301))
        items = []
        for p in range(self.run.num_calo):
            ecal, hcal = self.maps.noise(int(self.rng.integers(1, 6)))
            for _ in range(2):
                eta, phi = int(self.rng.integers(0, 14)), int(self.rng.integers(0, 18))
                if two_prong:
                    self.maps.add_two_prong(ecal, hcal, eta, phi, int(self.rng.integers(80, 400)))
                else:
                    self.maps.add_shower(ecal, hcal, eta, phi, int(self.rng.integers(40, 400)))
            found = cluster(ecal[None], hcal[None], SEED_THRESHOLD, VETO_FRACTION)
            row = [Jet(True, int(found["eta"][0, k]), int(found["phi"][0, k]), int(found["et"][0, k]))
                   for k in range(JETS) if found["valid"][0, k]]
            jets[p] = row + [absent_jet() for _ in range(JETS - len(row))]

            # A vertex track and a pile-up track pointing at each of the first clusters
            for jet in row[:3]:
                eta_f, phi_f = self.centre(p, jet)
                items.append(self.track(self.rng.integers(5, 40), eta_f + self.rng.integers(-3, 4),
                                        phi_f + self.rng.integers(-3, 4), primary + self.rng.integers(-5, 6)))
                items.append(self.track(self.rng.integers(5, 40), eta_f + self.rng.integers(-3, 4),
                                        phi_f + self.rng.integers(-3, 4), primary + 200 * (1 if primary < 0 else -1)))
        self.spread(tracks, items)
        return Event(jets, tracks, primary)

    # -------------------------------------------------------------------------
    # Corner cases
    # -------------------------------------------------------------------------
    def neutral_only(self, with_tracks):
        """Clusters on the lower half in phi, tracks only on the upper half."""
        jets, tracks = self.empty()
        for p in range(self.run.num_calo):
            jets[p] = [Jet(True, j * 2, j + 1, int(self.rng.integers(20, 600))) for j in range(JETS)]
        if with_tracks:
            self.spread(tracks, [self.track(self.rng.integers(5, 90), self.rng.integers(0, 112),
                                            self.rng.integers(100, 136), self.rng.integers(-20, 21))
                                 for _ in range(TRACKS * self.run.num_track)])
        return Event(jets, tracks)

    def edges(self, top):
        """Tracks across phi zero and at eta 0 and 1023, z0 at both histogram edges, the vertex at one."""
        jets, tracks = self.empty()
        last = self.run.num_calo - 1
        jets[0][0] = Jet(True, 0, 0, 300)
        jets[0][1] = Jet(True, 1, 17, 250)
        jets[last][0 if last else 2] = Jet(True, 13, 9, 280)
        items = [self.track(60, 2, 143, Z0_MIN), self.track(55, 3, 1, Z0_MIN + 10), self.track(50, 12, 142, Z0_MIN),
                 self.track(45, 0, 4, Z0_MIN + 3), self.track(40, 1023, 76, Z0_MAX), self.track(42, 1020, 2, Z0_MAX),
                 self.track(7, 0, 0, Z0_MAX - 5)]
        if top:
            items = [replace(track, z0=-1 - track.z0) for track in items]
        self.spread(tracks, items)
        return Event(jets, tracks)

    def ties(self):
        """A track midway between two clusters, and candidates of equal weighted pT of both types."""
        jets, tracks = self.empty()
        jets[0][0] = Jet(True, 5, 2, 50)
        jets[0][1] = Jet(True, 5, 3, 50)
        jets[0][2] = Jet(True, 10, 12, 50)
        eta_f = 8 * (5 + self.offsets[0]) + 4
        items = [self.track(30, eta_f, 24, 0), self.track(50, 300, 100, 2), self.track(50, 310, 110, -3),
                 self.track(50, 320, 120, 1)]
        self.spread(tracks, items)
        return Event(jets, tracks)

    def crowded(self):
        """Twelve vertex tracks per link and a neutral on every cluster, more than 13 candidates."""
        jets, tracks = self.empty()
        for p in range(self.run.num_calo):
            jets[p] = [Jet(True, 2 * j + 1, 3 * j, int(self.rng.integers(30, 300))) for j in range(JETS)]
        pts = [100, 101] + [int(self.rng.integers(3, 200)) for _ in range(TRACKS * self.run.num_track - 2)]
        self.spread(tracks, [self.track(pt, self.rng.integers(0, 900), self.rng.integers(0, 144),
                                        self.rng.integers(-8, 9)) for pt in pts])
        return Event(jets, tracks)

    def cut(self):
        """Valid tracks that every one fails QUALITY_MIN or PT_MIN."""
        jets, tracks = self.empty()
        jets[0][0] = Jet(True, 4, 4, 120)
        items = [self.track(self.rng.integers(3, 300), 36, 36, 0, quality=int(self.rng.integers(0, 2)))
                 for _ in range(6)]
        items += [self.track(self.rng.integers(0, 3), 36, 36, 0) for _ in range(6)]
        self.spread(tracks, items)
        return Event(jets, tracks)

    def no_vertex(self):
        """Present tracks too soft and too spread in z0 for VERTEX_MIN."""
        jets, tracks = self.empty()
        jets[0][0] = Jet(True, 6, 6, 200)
        self.spread(tracks, [self.track(5, 52, 52, -500 + 96 * n) for n in range(11)])
        return Event(jets, tracks)

    def saturating(self):
        """A cluster under capped vertex tracks for the PUPPI sum, another under three of pT 8191 for the track sum."""
        jets, tracks = self.empty()
        jets[0][0] = Jet(True, 7, 7, 900)
        jets[0][1] = Jet(True, 2, 14, 15)
        eta_a, phi_a = self.centre(0, jets[0][0])
        eta_b, phi_b = self.centre(0, jets[0][1])
        count = TRACKS * self.run.num_track
        items = [self.track(PT_MAX, eta_b, phi_b, 0) for _ in range(3)]
        items += [self.track(int(self.rng.choice([255, 256, 4000])), eta_a, phi_a, 0) for _ in range(count - 3)]
        self.spread(tracks, items)
        return Event(jets, tracks)


# -----------------------------------------------------------------------------
# Checks on what the crossings exercised
# -----------------------------------------------------------------------------
def features(run):
    """Name of every case reached in a frame that is not EMPTY."""
    seen = set()
    cap, puppi_cap = CUTS["vertex_pt_cap"], CUTS["puppi_pt_cap"]
    for prediction in run.predictions:
        if prediction.empty:
            continue
        result = prediction.result
        event = run.events[prediction.b]
        valid = sum(track.valid for row in event.tracks for track in row)
        present = result.track_present.astype(bool)
        clusters = result.cluster_present.astype(bool)
        if not valid:
            seen.add("no tracks")
        elif not present.any():
            seen.add("tracks all cut")
        elif not result.vertex_valid:
            seen.add("no vertex")
        if result.overflow:
            seen.add("more than 13")
        if (result.remainder[clusters] < 0).any():
            seen.add("track sum above energy")
        if (result.puppi_sum == PUPPI_SUM_MAX).any():
            seen.add("PUPPI sum saturated")
        if (result.track_sum == TRACK_SUM_MAX).any():
            seen.add("track sum saturated")
        for weight in (0, WEIGHT_ONE):
            if (result.weight[clusters] == weight).any():
                seen.add(f"weight {weight}")
        for edge in (Z0_MIN, Z0_MAX):
            if (result.track_z0[present] == edge).any():
                seen.add(f"z0 {edge}")
        if result.vertex_valid and result.vertex_bin in (0, 31):
            seen.add(f"vertex bin {result.vertex_bin}")
        for value, name in ((cap, "vertex cap"), (puppi_cap, "PUPPI cap")):
            if (result.track_pt[present] == value).any():
                seen.add(f"pT at {name}")
            if (result.track_pt[present] > value).any():
                seen.add(f"pT above {name}")
        for eta in (0, 1023):
            if (result.track_eta[present] == eta).any():
                seen.add(f"track eta {eta}")
        linked = result.link >= 0
        for n in np.flatnonzero(linked & present):
            d = abs(int(result.track_phi[n]) - int(result.cluster_phi[result.link[n]]))
            if d > PHI_FINE // 2:
                seen.add("link across phi zero")
            if not result.from_vertex[n]:
                seen.add("pile-up track on a cluster")
            row = result.dr2[n]
            best = row[result.link[n]]
            if ((row == best) & clusters).sum() > 1:
                seen.add("equal dr2")
        if clusters.any() and present.any() and not (linked & present).any():
            seen.add("neutral only")
        pts = {}
        for candidate in result.candidates:
            pts.setdefault(candidate.pt, set()).add("neutral" if candidate.neutral else "charged")
        for kinds in pts.values():
            if kinds == {"neutral", "charged"}:
                seen.add("equal pT of both types")
        counts = {}
        for candidate in result.candidates:
            key = (candidate.pt, candidate.neutral)
            counts[key] = counts.get(key, 0) + 1
        for (_, neutral), number in counts.items():
            if number > 1:
                seen.add("equal pT neutral" if neutral else "equal pT charged")
    return seen


WANTED = ["no tracks", "tracks all cut", "no vertex", "more than 13", "track sum above energy", "track sum saturated",
          "weight 0", "weight 256", "z0 -512", "z0 511", "vertex bin 0", "vertex bin 31", "pT at vertex cap",
          "pT above vertex cap", "pT at PUPPI cap", "pT above PUPPI cap", "track eta 0", "track eta 1023",
          "link across phi zero", "pile-up track on a cluster", "equal dr2", "neutral only", "equal pT of both types",
          "equal pT charged"]


def check_features(board):
    """Stimulus check: every listed case is reached at this size."""
    run = board.scenario
    seen = features(run)
    wanted = list(WANTED)
    if run.num_track > 1:
        wanted.append("PUPPI sum saturated")
    missing = [name for name in wanted if name not in seen]
    board.notes.append(f"cases reached: {', '.join(sorted(seen))}")
    return [f"plan: cases not reached: {', '.join(missing)}"] if missing else []


@cocotb.test()
async def test_synthetic_events(dut):
    """Showers from region maps with pile-up, and every corner case of the arithmetic, twice each."""
    run = scenario(dut, "synthetic_events", seed=1101, crossings=48, orbit=16, junk=True)
    run.config = event_config(run.num_calo, run.num_track)
    builder = Builder(run)
    makers = [lambda: builder.showers(False), lambda: builder.showers(True), lambda: builder.neutral_only(True),
              lambda: builder.neutral_only(False), lambda: builder.edges(False), lambda: builder.edges(True),
              builder.ties, builder.crowded, builder.cut,
              builder.no_vertex, builder.saturating]
    run.events = [makers[b % len(makers)]() for b in range(run.crossings)]
    run.checks.append(check_features)
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    run.checks.append(candidate_mix)
    await run_scenario(dut, run)
