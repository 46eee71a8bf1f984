# =============================================================================
# pf_system_plan.py : events, track frames and cycle plan
# =============================================================================
import numpy as np

import pjt_tb.stimulus as jet_plan
from pjt_bdt_tb.stimulus import read, write
from pjt_model import cluster
from pjt_pf_model import Bank, Jet, Track, latency, track_frame_beats
from pjt_pf_model.registers import register_map
from pjt_pf_model.timing import CALO_HEADER_WINDOW, LAST_BEAT_AT_LATEST, TRACK_HEADER_WINDOW, header_cycle
from pjt_tb.maps import RINGS, SECTORS, MapMaker

CROSSING = 14
NUM_CALO = 1
NUM_TRACK = 2
TRACKS = 12
JET_BEATS = 7
TRACK_BEATS = 14
DRAIN = 80
SETTLE = 40
FIRST_ACCESS = 8
ACCESS_CYCLES = 3
FINE = 8
PHI_FINE = 144
Z0_LIMIT = 500

# Header of crossing n leaves the jet processor in cycle s(n) + 28
PROCESSOR_HEADER = jet_plan.HEADER_DELAY[0]

# Reset, then the longest hunt of a jet processor receiver on links held valid,
# with room for the widest link skew
HUNT_CYCLES = jet_plan.RESET_CYCLES + 2 + 15 * CROSSING + jet_plan.WINDOW + 30

REGISTERS = {row.name: row.addr for row in register_map(NUM_CALO, NUM_TRACK).values()}
CONTROL = REGISTERS["CONTROL"]
RESYNC = 0x1

# Bank fields and their registers
BANK_REGISTERS = {
    "quality_min": "QUALITY_MIN",
    "pt_min": "PT_MIN",
    "vertex_pt_cap": "VERTEX_PT_CAP",
    "vertex_min": "VERTEX_MIN",
    "dz_max": "DZ_MAX",
    "dr2_link": "DR2_LINK",
    "calo_scale": "CALO_SCALE",
    "neutral_min": "NEUTRAL_MIN",
    "dr2_puppi": "DR2_PUPPI",
    "dr2_min": "DR2_MIN",
    "puppi_pt_cap": "PUPPI_PT_CAP",
    "alpha_offset": "ALPHA_OFFSET",
    "puppi_min": "PUPPI_MIN",
}

# Read back at the end, after the drain
READBACK = ("ID", "VERSION", "SIZE", "STATUS", "FRAMING_STICKY", "CRC_STICKY", "ALIGN_STICKY", "UPSTREAM_STICKY",
            "CROSSING_COUNT", "EMPTY_COUNT", "ORBIT_ERROR_COUNT", "NO_VERTEX_COUNT", "OVERFLOW_COUNT",
            "PILEUP_COUNT", "CALO_FRAMING_COUNT[0]", "CALO_ALIGN_COUNT[0]", "CALO_UPSTREAM_COUNT[0]",
            "TRACK_FRAMING_COUNT[0]", "TRACK_FRAMING_COUNT[1]", "TRACK_CRC_COUNT[0]", "TRACK_CRC_COUNT[1]",
            "TRACK_ALIGN_COUNT[0]", "TRACK_ALIGN_COUNT[1]")


def bank_writes(bank, base=None, label="set-up"):
    """Writes that turn the shadows from base into bank."""
    base = base or Bank()
    ops = []
    for name, register in BANK_REGISTERS.items():
        if getattr(bank, name) != getattr(base, name):
            ops.append(write(REGISTERS[register], getattr(bank, name), label=f"{label} {register}"))
    if bank.eta_offset[0] != base.eta_offset[0]:
        ops.append(write(REGISTERS["ETA_OFFSET[0]"], bank.eta_offset[0], label=f"{label} ETA_OFFSET[0]"))
    for index, (value, old) in enumerate(zip(bank.weight, base.weight)):
        if value != old:
            ops.append(write(REGISTERS[f"WEIGHT[{index}]"], value, label=f"{label} WEIGHT[{index}]"))
    return ops


# -----------------------------------------------------------------------------
# Synthetic events
# -----------------------------------------------------------------------------
class Event:
    """Vertices, tracks and cluster kinds of one crossing."""

    def __init__(self, primary_z, pileup_z):
        self.primary_z = primary_z
        self.pileup_z = pileup_z
        self.tracks = []
        self.kinds = []


class EventMaker:
    """Showers and two-prong deposits on noise, and tracks from a primary and pile-up vertices.

    Tracks of a charged cluster come from the primary vertex and point into
    the region of the jet that clustering finds, so they link to it. Pile-up
    clusters get their tracks from a pile-up vertex, and neutral clusters get
    none.
    """

    def __init__(self, seed, eta_offset, quality_min, pt_min):
        self.seed = seed
        self.eta_offset = eta_offset
        self.quality_min = quality_min
        self.pt_min = pt_min

    def deposits(self, rng, n):
        maker = MapMaker((self.seed, 31, n))
        ecal, hcal = maker.noise(int(rng.integers(1, 6)))
        for _ in range(int(rng.integers(2, 6))):
            maker.add_shower(ecal, hcal, int(rng.integers(0, RINGS)), int(rng.integers(0, SECTORS)),
                             int(rng.integers(40, 450)), spread=rng.uniform(0.15, 0.45),
                             hcal_share=rng.uniform(0.1, 0.9))
        for _ in range(int(rng.integers(0, 2))):
            maker.add_two_prong(ecal, hcal, int(rng.integers(0, RINGS)), int(rng.integers(0, SECTORS)),
                                int(rng.integers(80, 450)))
        return ecal, hcal

    def track(self, rng, eta_f, phi_f, pt, z0):
        quality = int(rng.integers(self.quality_min, 8))
        pt = max(int(pt), self.pt_min)
        # A few tracks just below the cuts
        if rng.random() < 0.06 and self.quality_min:
            quality = int(rng.integers(0, self.quality_min))
        elif rng.random() < 0.06 and self.pt_min:
            pt = int(rng.integers(1, self.pt_min))
        z0 = int(np.clip(z0, -Z0_LIMIT, Z0_LIMIT))
        return Track(True, min(pt, 8191), int(eta_f), int(phi_f) % PHI_FINE, z0, int(rng.integers(0, 2)), quality)

    def in_region(self, rng, eta, phi):
        """Fine position inside the region of local ring eta and sector phi."""
        return FINE * (eta + self.eta_offset) + int(rng.integers(0, FINE)), FINE * phi + int(rng.integers(0, FINE))

    def anywhere(self, rng):
        return FINE * self.eta_offset + int(rng.integers(0, FINE * RINGS)), int(rng.integers(0, PHI_FINE))

    def event(self, n, jets):
        """Tracks for the jets that clustering finds in the crossing's map.

        jets holds (eta, phi, et) of every valid jet, leading first.
        """
        rng = np.random.default_rng((self.seed, 53, n))
        primary_z = int(rng.integers(-200, 201))
        pileup_z = []
        wanted = int(rng.integers(1, 4))
        while len(pileup_z) < wanted:
            z = int(rng.integers(-480, 481))
            if abs(z - primary_z) > 100:
                pileup_z.append(z)
        event = Event(primary_z, pileup_z)

        # Crossings without tracks, so without a vertex
        if rng.random() < 0.08:
            event.kinds = ["neutral"] * len(jets)
            return event

        tracks = []
        for eta, phi, et in jets:
            kind = rng.choice(["charged", "pileup", "neutral"], p=[0.5, 0.2, 0.3])
            event.kinds.append(str(kind))
            if kind == "neutral":
                continue
            count = int(rng.integers(1, 5)) if kind == "charged" else int(rng.integers(1, 4))
            share = rng.uniform(0.3, 1.3) if kind == "charged" else rng.uniform(0.05, 0.5)
            parts = rng.dirichlet(np.ones(count)) * share * et
            z = primary_z if kind == "charged" else pileup_z[int(rng.integers(0, len(pileup_z)))]
            for part in parts:
                eta_f, phi_f = self.in_region(rng, eta, phi)
                tracks.append(self.track(rng, eta_f, phi_f, part + 1, z + int(rng.integers(-6, 7))))

        # Primary tracks away from the clusters and pile-up tracks anywhere
        for _ in range(int(rng.integers(0, 4))):
            eta_f, phi_f = self.anywhere(rng)
            tracks.append(self.track(rng, eta_f, phi_f, rng.integers(2, 30), primary_z + int(rng.integers(-6, 7))))
        for _ in range(int(rng.integers(2, 9))):
            eta_f, phi_f = self.anywhere(rng)
            z = pileup_z[int(rng.integers(0, len(pileup_z)))] + int(rng.integers(-10, 11))
            tracks.append(self.track(rng, eta_f, phi_f, rng.integers(1, 40), z))

        rng.shuffle(tracks)
        event.tracks = tracks[:NUM_TRACK * TRACKS]
        return event

    def links(self, n, event):
        """The tracks spread over random slots of both links, absent slots holding junk."""
        rng = np.random.default_rng((self.seed, 71, n))
        slots = rng.permutation(NUM_TRACK * TRACKS)
        links = [[None] * TRACKS for _ in range(NUM_TRACK)]
        for track, slot in zip(event.tracks, slots):
            links[slot // TRACKS][slot % TRACKS] = track
        for t in range(NUM_TRACK):
            for k in range(TRACKS):
                if links[t][k] is None:
                    links[t][k] = Track(False, int(rng.integers(0, 8192)), int(rng.integers(0, 1024)),
                                        int(rng.integers(0, 256)), int(rng.integers(-512, 512)),
                                        int(rng.integers(0, 2)), int(rng.integers(0, 8)))
        return links


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
class PfSystemPlan:
    """The jet processor and the correlator locked to one marker.

    The correlator's delay places the jet processor's header of crossing n
    at s(n) + 4 - slack of the correlator's timer, so a slack of zero is the
    late edge of the window. The track links are driven at the given header
    offsets from s(n).
    """

    def __init__(self, name, seed=1, orbit=12, orbits=3, processor_delay=10, skew=20, slack=0,
                 track_offsets=(-3, -17), bank=None, second_bank=None, cluster_threshold=None):
        self.name = name
        self.seed = seed
        self.orbit = orbit
        self.crossings = orbit * orbits
        self.notes = []

        # Jet processor
        self.processor = jet_plan.Scenario(0, self.crossings, seed=seed + 300, skew=skew, delay=processor_delay,
                                           orbit=orbit, name=f"{name}_processor")
        assert processor_delay <= 63, "jet processor alignment delay above 63"
        if cluster_threshold is not None and orbits > 1:
            self.threshold_change = ((orbits - 1) * orbit, cluster_threshold)
            self.processor.change_config(self.threshold_change[0], threshold=cluster_threshold)
        else:
            self.threshold_change = None

        # Correlator delay and arrival offsets
        self.correlator_delay = processor_delay + PROCESSOR_HEADER - CALO_HEADER_WINDOW[1] + slack
        self.calo_offset = processor_delay + PROCESSOR_HEADER - self.correlator_delay
        self.track_offsets = tuple(track_offsets)
        assert CALO_HEADER_WINDOW[0] <= self.calo_offset <= CALO_HEADER_WINDOW[1]
        assert all(TRACK_HEADER_WINDOW[0] <= offset <= TRACK_HEADER_WINDOW[1] for offset in self.track_offsets)
        assert self.correlator_delay <= 255

        # Correlator banks of the first orbit and of the later ones
        self.bank = bank or Bank()
        self.second_bank = second_bank
        self.second_cycle = None
        self.setup = [write(REGISTERS["ALIGN_DELAY"], self.correlator_delay, label="delay")]
        self.setup += bank_writes(self.bank)

        # One lock marker for both blocks
        setups = (len(self.processor.setup), len(self.setup))
        busy = FIRST_ACCESS + ACCESS_CYCLES * max(setups) + 20
        self.lock_cycle = max(busy, HUNT_CYCLES + processor_delay)
        self.processor.origin = self.lock_cycle - 1 + processor_delay
        self.processor.finalize()
        assert self.processor.start(0) + PROCESSOR_HEADER == self.calo_header(0)
        self.timed = []
        self.plan_changes()
        self.processor.finish()
        assert min(self.processor.marker_cycles) == self.lock_cycle

        # Events of every crossing on the processor's links, tracks pointing at its jets
        self.events = EventMaker(seed, self.bank.eta_offset[0], self.bank.quality_min, self.bank.pt_min)
        self.plan_events()

        # Resync after the last crossing starts, then the read-back
        self.resync_cycle = self.start(self.crossings - 1) + 3
        self.timed.append(write(CONTROL, RESYNC, cycle=self.resync_cycle, label="resync"))
        self.final = [read(REGISTERS[name], label=name) for name in READBACK]
        self.readback = self.resync_cycle + DRAIN + latency(NUM_CALO) + SETTLE

    # -------------------------------------------------------------------------
    # Timing
    # -------------------------------------------------------------------------
    def start(self, n):
        """Start cycle of crossing n in the correlator."""
        return self.lock_cycle + 1 + self.correlator_delay + CROSSING * n

    def calo_header(self, n):
        return self.start(n) + self.calo_offset

    def track_header(self, t, n):
        return self.start(n) + self.track_offsets[t]

    def header_cycle(self, n):
        return header_cycle(self.start(n), NUM_CALO)

    def last_input_beat(self, n):
        return max([self.calo_header(n) + JET_BEATS - 1]
                   + [self.track_header(t, n) + TRACK_BEATS - 1 for t in range(NUM_TRACK)])

    def latency(self):
        """Latency from the latest last input beat, L plus the slack of the latest input."""
        return latency(NUM_CALO) + self.start(0) + LAST_BEAT_AT_LATEST - self.last_input_beat(0)

    def epoch(self, n):
        """Every orbit start applies, the lock included."""
        return (n // self.orbit + 1) % 2

    def bc(self, n):
        return n % self.orbit

    def bank_of(self, n):
        if self.second_bank is not None and n >= self.orbit:
            return self.second_bank
        return self.bank

    @property
    def processor_readback(self):
        return self.processor.end_cycle + DRAIN + SETTLE

    # -------------------------------------------------------------------------
    # Plan
    # -------------------------------------------------------------------------
    def plan_changes(self):
        """Second bank written early in the first orbit, and the seed threshold change."""
        if self.second_bank is not None:
            self.second_cycle = self.start(2)
            ops = bank_writes(self.second_bank, self.bank, label="second")
            ops[0].cycle = self.second_cycle
            self.timed.extend(ops)
        if self.threshold_change is not None:
            first, value = self.threshold_change
            op = jet_plan.ApbOp(True, jet_plan.SEED_THRESHOLD, value,
                                cycle=self.processor.start(first - self.orbit // 2), label="seed threshold")
            self.processor.timed.append(op)

    def plan_events(self):
        processor = self.processor
        self.planned = {}
        self.planned_kinds = []
        self.track_links = {}
        self.track_pins = {}
        for n in range(self.crossings):
            rng = np.random.default_rng((self.seed, 17, n))
            ecal, hcal = self.events.deposits(rng, n)
            processor.set_map(n, ecal, hcal)
            cfg = processor.config_of(n)
            found = cluster(ecal[None], hcal[None], cfg["threshold"], cfg["fraction"])
            jets = [(int(found["eta"][0, k]), int(found["phi"][0, k]), int(found["et"][0, k]))
                    for k in range(6) if found["valid"][0, k]]
            self.planned[n] = [Jet(True, eta, phi, et) for eta, phi, et in jets]
            event = self.events.event(n, jets)
            links = self.events.links(n, event)
            self.track_links[n] = links
            for t in range(NUM_TRACK):
                for k, beat in enumerate(track_frame_beats(self.bc(n), links[t])):
                    self.track_pins[(t, self.track_header(t, n) + k)] = beat
            self.planned_kinds += event.kinds

    def track_beat(self, t, cycle):
        """Valid and beat of track link t in a cycle."""
        beat = self.track_pins.get((t, cycle))
        return (0, 0) if beat is None else (1, beat)

    def describe(self):
        kinds = {kind: self.planned_kinds.count(kind) for kind in ("charged", "pileup", "neutral")}
        tracks = sum(track.valid for links in self.track_links.values() for link in links for track in link)
        self.notes.append(
            f"lock marker in cycle {self.lock_cycle}, {self.crossings} crossings in orbits of {self.orbit}, "
            f"processor delay {self.processor.delay}, correlator delay {self.correlator_delay}, cluster header "
            f"at s(n) {self.calo_offset:+d}, track headers at s(n) {self.track_offsets[0]:+d} and "
            f"{self.track_offsets[1]:+d}, {len(self.setup)} correlator set-up accesses")
        self.notes.append(f"planned jets by kind {kinds}, {tracks} valid tracks")
        return self.notes


__all__ = ["PfSystemPlan", "NUM_CALO", "NUM_TRACK", "JET_BEATS", "TRACK_BEATS", "REGISTERS", "READBACK",
           "FIRST_ACCESS", "DRAIN", "SETTLE"]
