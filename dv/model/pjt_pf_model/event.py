# =============================================================================
# event.py : vertex, links, PUPPI weights and candidates of a crossing
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from .frames import CANDIDATES, JETS, TRACKS, Candidate, OutputFrame

HISTOGRAM_BINS = 32
Z0_OFFSET = 512
BIN_SHIFT = 5
DELTA_CLAMP = 16
PHI_FINE = 144
FINE_STEP = 8
FINE_CENTRE = 4
TRACK_SUM_MAX = (1 << 14) - 1
PUPPI_SUM_MAX = (1 << 32) - 1
RECIP_ENTRIES = 256
ALPHA_LAST = 63
NEUTRAL_INDEX_BASE = 48

# RECIP[0] is never addressed because DR2_MIN is at least 1
RECIP = np.array([0] + [4096 // d for d in range(1, RECIP_ENTRIES)], dtype=np.int64)


@dataclass
class EventResult:
    """Arithmetic of one crossing (6.1 to 6.8).

    Per-track arrays are indexed by 12t + k and per-cluster arrays by
    6p + j. The dr2 matrix holds -1 where the track or the cluster is
    absent.
    """

    track_present: np.ndarray
    track_pt: np.ndarray
    track_eta: np.ndarray
    track_phi: np.ndarray
    track_z0: np.ndarray
    track_charge: np.ndarray
    cluster_present: np.ndarray
    cluster_eta: np.ndarray
    cluster_phi: np.ndarray
    cluster_et: np.ndarray
    histogram: np.ndarray
    three_bin: np.ndarray
    vertex_bin: int
    vertex_valid: bool
    vertex_z: int
    from_vertex: np.ndarray
    dr2: np.ndarray
    link: np.ndarray
    track_sum: np.ndarray
    puppi_sum: np.ndarray
    energy: np.ndarray
    remainder: np.ndarray
    alpha: np.ndarray
    weight: np.ndarray
    weighted_pt: np.ndarray
    candidates: list = field(default_factory=list)
    top13: list = field(default_factory=list)
    ht: int = 0
    charged_count: int = 0
    neutral_count: int = 0
    pileup_count: int = 0

    @property
    def present(self):
        return self.track_present

    @property
    def overflow(self):
        return len(self.candidates) > CANDIDATES


# -----------------------------------------------------------------------------
# Tracks and clusters
# -----------------------------------------------------------------------------
def input_read(read, mask, index):
    """An input is read unless it is masked or its first check failed (4.3)."""
    return bool(read) and not (mask >> index) & 1


def track_present(track, read, bank):
    """VALID, input read, QUALITY >= QUALITY_MIN and PT >= PT_MIN (6.1)."""
    return bool(track.valid) and read and track.quality >= bank.quality_min and track.pt >= bank.pt_min


def cluster_fine_position(jet, eta_offset):
    """eta_f = 8 (ETA + ETA_OFFSET[p]) + 4 and phi_f = 8 PHI + 4 (6.2)."""
    eta_f = FINE_STEP * (jet.eta + eta_offset) + FINE_CENTRE
    phi_f = FINE_STEP * jet.phi + FINE_CENTRE
    return eta_f, phi_f


# -----------------------------------------------------------------------------
# Primary vertex
# -----------------------------------------------------------------------------
def vertex_bin_of(z0):
    """Bin i = (Z0 + 512) >> 5 (6.3)."""
    return (z0 + Z0_OFFSET) >> BIN_SHIFT


def vertex_histogram(present, pt, z0, vertex_pt_cap):
    """pT-weighted z0 histogram with the pT capped at VERTEX_PT_CAP (6.3)."""
    histogram = np.zeros(HISTOGRAM_BINS, dtype=np.int64)
    for index in np.flatnonzero(present):
        histogram[vertex_bin_of(int(z0[index]))] += min(int(pt[index]), vertex_pt_cap)
    return histogram


def three_bin_sums(histogram):
    """W[i] = H[i-1] + H[i] + H[i+1], with H zero beyond both ends (6.3)."""
    sums = np.zeros(HISTOGRAM_BINS, dtype=np.int64)
    for i in range(HISTOGRAM_BINS):
        for j in (i - 1, i, i + 1):
            if 0 <= j < HISTOGRAM_BINS:
                sums[i] += histogram[j]
    return sums


def find_vertex(three_bin, histogram, vertex_min):
    """Largest three-bin sum, then the larger centre bin, then the lower bin,
    valid at VERTEX_MIN (6.3)."""
    best = 0
    for i in range(1, HISTOGRAM_BINS):
        if (three_bin[i], histogram[i]) > (three_bin[best], histogram[best]):
            best = i
    return best, bool(three_bin[best] >= vertex_min)


def vertex_position(vertex_bin):
    """z_PV = 32i + 16 - 512 (6.3)."""
    return (1 << BIN_SHIFT) * vertex_bin + (1 << (BIN_SHIFT - 1)) - Z0_OFFSET


def from_primary_vertex(present, z0, vertex_valid, vertex_z, dz_max):
    """Present, vertex valid and abs(Z0 - z_PV) <= DZ_MAX (6.3)."""
    if not vertex_valid:
        return np.zeros(len(present), dtype=bool)
    return present & (np.abs(z0 - vertex_z) <= dz_max)


# -----------------------------------------------------------------------------
# Distance and link
# -----------------------------------------------------------------------------
def distance2(track_eta, track_phi, cluster_eta, cluster_phi):
    """dr2 with both deltas clamped at 16 and phi wrapping at 144 (6.4)."""
    deta = min(abs(track_eta - cluster_eta), DELTA_CLAMP)
    d = abs(track_phi - cluster_phi)
    dphi = min(d, PHI_FINE - d, DELTA_CLAMP)
    return deta * deta + dphi * dphi


def distance_matrix(track_present, track_eta, track_phi, cluster_present, cluster_eta, cluster_phi):
    dr2 = np.full((len(track_present), len(cluster_present)), -1, dtype=np.int64)
    for n in np.flatnonzero(track_present):
        for c in np.flatnonzero(cluster_present):
            dr2[n, c] = distance2(int(track_eta[n]), int(track_phi[n]), int(cluster_eta[c]), int(cluster_phi[c]))
    return dr2


def link_track(row, cluster_present, dr2_link):
    """Nearest present cluster within DR2_LINK, lower index on ties, else -1 (6.4)."""
    best = -1
    for c in np.flatnonzero(cluster_present):
        if row[c] <= dr2_link and (best < 0 or row[c] < row[best]):
            best = int(c)
    return best


# -----------------------------------------------------------------------------
# Track sums and PUPPI sums
# -----------------------------------------------------------------------------
def track_sums(link, pt, clusters):
    """PT of every linked track added to its cluster, saturating at 16383 (6.5)."""
    sums = np.zeros(clusters, dtype=np.int64)
    for n, c in enumerate(link):
        if c >= 0:
            sums[c] = min(sums[c] + int(pt[n]), TRACK_SUM_MAX)
    return sums


def puppi_term(pt, dr2, bank):
    """min(PT, PUPPI_PT_CAP)^2 x RECIP[max(dr2, DR2_MIN)] (6.5)."""
    capped = min(pt, bank.puppi_pt_cap)
    return capped * capped * int(RECIP[max(dr2, bank.dr2_min)])


def puppi_sums(from_vertex, pt, dr2, cluster_present, bank):
    """Terms of the vertex tracks within DR2_PUPPI, saturating at 2^32 - 1 (6.5)."""
    sums = np.zeros(len(cluster_present), dtype=np.int64)
    for n in np.flatnonzero(from_vertex):
        for c in np.flatnonzero(cluster_present):
            if dr2[n, c] <= bank.dr2_puppi:
                sums[c] = min(int(sums[c]) + puppi_term(int(pt[n]), int(dr2[n, c]), bank), PUPPI_SUM_MAX)
    return sums


# -----------------------------------------------------------------------------
# Neutral finish
# -----------------------------------------------------------------------------
def calibrated_energy(et, calo_scale):
    """E = (ET x CALO_SCALE + 64) >> 7 (6.7)."""
    return (et * calo_scale + 64) >> 7


def alpha_code(puppi_sum):
    """A = 8 (e + 1) + f, with e the leading one of S and f the next three bits (6.7)."""
    if puppi_sum == 0:
        return 0
    e = puppi_sum.bit_length() - 1
    if e >= 3:
        f = (puppi_sum >> (e - 3)) & 7
    else:
        f = (puppi_sum << (3 - e)) & 7
    return 8 * (e + 1) + f


def neutral_weight(alpha, bank):
    """W = WEIGHT[clamp(A - ALPHA_OFFSET, 0, 63)] (6.7)."""
    return bank.weight[min(max(alpha - bank.alpha_offset, 0), ALPHA_LAST)]


def weighted_pt(remainder, weight):
    """(R x W + 128) >> 8 (6.7)."""
    return (remainder * weight + 128) >> 8


def neutral_passes(remainder, pt, bank):
    """R >= NEUTRAL_MIN and weighted pT >= PUPPI_MIN (6.7)."""
    return remainder >= bank.neutral_min and pt >= bank.puppi_min


# -----------------------------------------------------------------------------
# Candidates and sums
# -----------------------------------------------------------------------------
def charged_candidate(n, track, link):
    """A vertex track with weight one (6.6)."""
    return Candidate(
        valid=True,
        neutral=False,
        linked=link >= 0,
        pt=track.pt,
        eta=track.eta,
        phi=track.phi,
        z0_weight=track.z0,
        charge=track.charge,
        cluster=max(link, 0),
        index=n,
    )


def neutral_candidate(c, pt, eta_f, phi_f, weight):
    """A cluster left with a weighted remainder (6.7)."""
    return Candidate(
        valid=True,
        neutral=True,
        linked=True,
        pt=pt,
        eta=eta_f,
        phi=phi_f,
        z0_weight=weight,
        charge=0,
        cluster=c,
        index=NEUTRAL_INDEX_BASE + c,
    )


def candidate_order(candidates):
    """Weighted pT highest first, then the lower candidate index (6.8)."""
    return sorted(candidates, key=lambda candidate: (-candidate.pt, candidate.index))


# -----------------------------------------------------------------------------
# Crossing
# -----------------------------------------------------------------------------
def flatten_tracks(bank, num_track, tracks, track_read):
    rows = []
    present = []
    for t in range(num_track):
        read = input_read(track_read[t], bank.track_mask, t)
        link_tracks = list(tracks[t]) if t < len(tracks) else []
        if len(link_tracks) > TRACKS:
            raise ValueError(f"{len(link_tracks)} tracks on link {t}")
        for k in range(TRACKS):
            track = link_tracks[k] if k < len(link_tracks) else None
            rows.append(track)
            present.append(track is not None and track_present(track, read, bank))
    return rows, np.array(present, dtype=bool)


def flatten_clusters(bank, num_calo, jets, calo_read):
    rows = []
    present = []
    for p in range(num_calo):
        read = input_read(calo_read[p], bank.calo_mask, p)
        input_jets = list(jets[p]) if p < len(jets) else []
        if len(input_jets) > JETS:
            raise ValueError(f"{len(input_jets)} jets on input {p}")
        for j in range(JETS):
            jet = input_jets[j] if j < len(input_jets) else None
            rows.append((p, jet))
            present.append(jet is not None and bool(jet.valid) and read)
    return rows, np.array(present, dtype=bool)


def field_array(rows, name):
    return np.array([getattr(row, name) if row is not None else 0 for row in rows], dtype=np.int64)


def process_crossing(bank, num_calo, num_track, jets, tracks, calo_read, track_read):
    """Arithmetic of section 6 for one crossing with the crossing's bank.

    jets[p] and tracks[t] hold up to 6 jets and 12 tracks, the rest being
    absent. An input masked in the bank is treated as not read even when
    its read flag is set (4.3).
    """
    track_rows, present = flatten_tracks(bank, num_track, tracks, track_read)
    pt = field_array(track_rows, "pt")
    eta = field_array(track_rows, "eta")
    phi = field_array(track_rows, "phi")
    z0 = field_array(track_rows, "z0")
    charge = field_array(track_rows, "charge")

    cluster_rows, cluster_present = flatten_clusters(bank, num_calo, jets, calo_read)
    clusters = len(cluster_rows)
    cluster_eta = np.zeros(clusters, dtype=np.int64)
    cluster_phi = np.zeros(clusters, dtype=np.int64)
    cluster_et = np.zeros(clusters, dtype=np.int64)
    for c, (p, jet) in enumerate(cluster_rows):
        if jet is not None:
            cluster_eta[c], cluster_phi[c] = cluster_fine_position(jet, bank.eta_offset[p])
            cluster_et[c] = jet.et

    # Vertex
    histogram = vertex_histogram(present, pt, z0, bank.vertex_pt_cap)
    three_bin = three_bin_sums(histogram)
    vertex_bin, vertex_valid = find_vertex(three_bin, histogram, bank.vertex_min)
    vertex_z = vertex_position(vertex_bin)
    from_vertex = from_primary_vertex(present, z0, vertex_valid, vertex_z, bank.dz_max)

    # Links and sums
    dr2 = distance_matrix(present, eta, phi, cluster_present, cluster_eta, cluster_phi)
    link = np.full(len(track_rows), -1, dtype=np.int64)
    for n in np.flatnonzero(present):
        link[n] = link_track(dr2[n], cluster_present, bank.dr2_link)
    track_sum = track_sums(link, pt, clusters)
    puppi_sum = puppi_sums(from_vertex, pt, dr2, cluster_present, bank)

    # Charged candidates
    candidates = []
    for n in np.flatnonzero(from_vertex):
        candidates.append(charged_candidate(int(n), track_rows[n], int(link[n])))
    pileup_count = int(np.count_nonzero(present & ~from_vertex))

    # Neutral candidates
    energy = np.zeros(clusters, dtype=np.int64)
    remainder = np.zeros(clusters, dtype=np.int64)
    alpha = np.zeros(clusters, dtype=np.int64)
    weight = np.zeros(clusters, dtype=np.int64)
    neutral_pt = np.zeros(clusters, dtype=np.int64)
    for c in np.flatnonzero(cluster_present):
        energy[c] = calibrated_energy(int(cluster_et[c]), bank.calo_scale)
        remainder[c] = energy[c] - track_sum[c]
        alpha[c] = alpha_code(int(puppi_sum[c]))
        weight[c] = neutral_weight(int(alpha[c]), bank)
        if remainder[c] >= bank.neutral_min:
            neutral_pt[c] = weighted_pt(int(remainder[c]), int(weight[c]))
        if neutral_passes(int(remainder[c]), int(neutral_pt[c]), bank):
            candidates.append(
                neutral_candidate(int(c), int(neutral_pt[c]), int(cluster_eta[c]), int(cluster_phi[c]), int(weight[c]))
            )

    # Order and sums
    ordered = candidate_order(candidates)
    return EventResult(
        track_present=present,
        track_pt=pt,
        track_eta=eta,
        track_phi=phi,
        track_z0=z0,
        track_charge=charge,
        cluster_present=cluster_present,
        cluster_eta=cluster_eta,
        cluster_phi=cluster_phi,
        cluster_et=cluster_et,
        histogram=histogram,
        three_bin=three_bin,
        vertex_bin=vertex_bin,
        vertex_valid=vertex_valid,
        vertex_z=vertex_z,
        from_vertex=from_vertex,
        dr2=dr2,
        link=link,
        track_sum=track_sum,
        puppi_sum=puppi_sum,
        energy=energy,
        remainder=remainder,
        alpha=alpha,
        weight=weight,
        weighted_pt=neutral_pt,
        candidates=ordered,
        top13=ordered[:CANDIDATES],
        ht=sum(candidate.pt for candidate in ordered),
        charged_count=sum(1 for candidate in ordered if not candidate.neutral),
        neutral_count=sum(1 for candidate in ordered if candidate.neutral),
        pileup_count=pileup_count,
    )


# -----------------------------------------------------------------------------
# Expected output frame
# -----------------------------------------------------------------------------
def expected_frame(bc, orbit_start, epoch, empty, calo_bad_mask, track_bad_mask, result):
    """Output frame of a crossing (7.2, 7.3).

    An EMPTY frame keeps the header's bunch counter, flags and masks and
    zeroes the rest, so result may be None for it.
    """
    frame = OutputFrame(
        bc=bc,
        empty=bool(empty),
        orbit_start=bool(orbit_start),
        epoch=epoch,
        calo_bad_mask=calo_bad_mask,
        track_bad_mask=track_bad_mask,
    )
    if empty:
        return frame
    if result is None:
        raise ValueError("a frame that is not EMPTY needs its event result")
    frame.vertex_valid = result.vertex_valid
    frame.vertex_bin = result.vertex_bin
    frame.charged_count = result.charged_count
    frame.neutral_count = result.neutral_count
    frame.ht = result.ht
    frame.candidates = list(result.top13) + [Candidate() for _ in range(CANDIDATES - len(result.top13))]
    return frame
