# =============================================================================
# link_reference.py : track to cluster link and sums in Python
# =============================================================================
from dataclasses import dataclass, field

LINK_TRACKS = 12
CALO_JETS = 6
PHI_PERIOD = 144
DELTA_MAX = 16
DR2_LIMIT_MAX = 255
TRACK_SUM_MAX = (1 << 14) - 1
PUPPI_SUM_MAX = (1 << 32) - 1
RECIP_ONE = 4096
Z0_BITS = 10

RECIP = [0] + [RECIP_ONE // d for d in range(1, DR2_LIMIT_MAX + 1)]


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
@dataclass
class Cluster:
    present: int = 0
    eta: int = 0
    phi: int = 0
    et: int = 0


@dataclass
class Track:
    present: int = 0
    pt: int = 0
    vertex_pt: int = 0
    eta: int = 0
    phi: int = 0
    z0: int = 0
    charge: int = 0


@dataclass
class Vertex:
    valid: int = 0
    bin: int = 0

    def z(self):
        return 32 * self.bin + 16 - 512


@dataclass
class Bank:
    dz_max: int = 32
    dr2_link: int = 64
    dr2_puppi: int = 255
    dr2_min: int = 1
    puppi_pt_cap: int = 255
    other: dict = field(default_factory=dict)


@dataclass
class Candidate:
    valid: int = 0
    neutral: int = 0
    linked: int = 0
    pt: int = 0
    eta: int = 0
    phi: int = 0
    z0_weight: int = 0
    charge: int = 0
    cluster: int = 0
    index: int = 0


@dataclass
class Finish:
    cluster: Cluster
    track_sum: int = 0
    puppi_sum: int = 0


@dataclass
class Result:
    candidates: list
    pileup_count: int
    finish: list


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
def dr2(track, cluster):
    deta = min(abs(track.eta - cluster.eta), DELTA_MAX)
    d = abs(track.phi - cluster.phi)
    dphi = min(d, PHI_PERIOD - d, DELTA_MAX)
    return deta * deta + dphi * dphi


def link(track, clusters, bank):
    """Index of the nearest present cluster within DR2_LINK, lowest index on ties, or None."""
    best = None
    best_dr2 = None
    for c, cluster in enumerate(clusters):
        if not cluster.present:
            continue
        distance = dr2(track, cluster)
        if distance <= bank.dr2_link and (best is None or distance < best_dr2):
            best, best_dr2 = c, distance
    return best


def from_vertex(track, vertex, bank):
    return bool(track.present and vertex.valid and abs(track.z0 - vertex.z()) <= bank.dz_max)


def puppi_term(track, distance, bank):
    pt = min(track.pt, bank.puppi_pt_cap)
    return pt * pt * RECIP[max(distance, bank.dr2_min)]


def z0_field(z0):
    return z0 & ((1 << Z0_BITS) - 1)


# -----------------------------------------------------------------------------
# One crossing
# -----------------------------------------------------------------------------
def crossing(clusters, tracks, vertex, bank):
    """clusters[c] for c = 6p + j, tracks[t][k]; candidates[k][t] in the order they leave."""
    track_sum = [0] * len(clusters)
    puppi_sum = [0] * len(clusters)
    candidates = [[Candidate() for _ in tracks] for _ in range(LINK_TRACKS)]
    pileup = 0

    for t, link_tracks in enumerate(tracks):
        for k, track in enumerate(link_tracks):
            if not track.present:
                continue
            linked = link(track, clusters, bank)
            if linked is not None:
                track_sum[linked] = min(track_sum[linked] + track.pt, TRACK_SUM_MAX)

            if not from_vertex(track, vertex, bank):
                pileup += 1
                continue

            for c, cluster in enumerate(clusters):
                distance = dr2(track, cluster)
                if cluster.present and distance <= bank.dr2_puppi:
                    puppi_sum[c] = min(puppi_sum[c] + puppi_term(track, distance, bank), PUPPI_SUM_MAX)

            candidates[k][t] = Candidate(
                valid=1,
                neutral=0,
                linked=int(linked is not None),
                pt=track.pt,
                eta=track.eta,
                phi=track.phi,
                z0_weight=z0_field(track.z0),
                charge=track.charge,
                cluster=0 if linked is None else linked,
                index=LINK_TRACKS * t + k,
            )

    finish = [Finish(Cluster(**vars(cluster)) if cluster.present else Cluster(), track_sum[c], puppi_sum[c])
              for c, cluster in enumerate(clusters)]
    return Result(candidates, pileup, finish)
