# =============================================================================
# test_link.py : distances and links against a brute-force matrix
# =============================================================================
import numpy as np
import pytest
from scipy.spatial.distance import cdist

from events import cluster, run, vertex_track
from pjt_pf_model import Bank, Jet, Track


def clamped_distance(u, v):
    deta = min(abs(u[0] - v[0]), 16)
    d = abs(u[1] - v[1])
    dphi = min(d, 144 - d, 16)
    return deta * deta + dphi * dphi


@pytest.mark.parametrize("num_calo,num_track", [(1, 1), (2, 2), (4, 4)])
def test_against_cdist(num_calo, num_track):
    rng = np.random.default_rng(100 * num_calo + num_track)
    for _ in range(60):
        bank = Bank(dr2_link=int(rng.integers(256)), eta_offset=[int(rng.integers(115)) for _ in range(4)])
        jets = [
            [
                Jet(bool(rng.random() < 0.7), int(rng.integers(14)), int(rng.integers(18)), int(rng.integers(1 << 13)))
                for _ in range(6)
            ]
            for _ in range(num_calo)
        ]
        # Tracks near the clusters so that most link and many tie
        tracks = []
        for _ in range(num_track):
            link = []
            for _ in range(12):
                p, j = int(rng.integers(num_calo)), int(rng.integers(6))
                eta = 8 * (jets[p][j].eta + bank.eta_offset[p]) + int(rng.integers(-20, 21))
                phi = (8 * jets[p][j].phi + int(rng.integers(-20, 21))) % 144
                link.append(Track(bool(rng.random() < 0.8), int(rng.integers(1, 1 << 13)), max(eta, 0), phi, 0, 0, 7))
            tracks.append(link)
        result = run(tracks, jets, bank=bank, num_calo=num_calo, num_track=num_track)

        track_points = np.array([[t.eta, t.phi] for link in tracks for t in link])
        cluster_points = np.array(
            [[8 * (jet.eta + bank.eta_offset[p]) + 4, 8 * jet.phi + 4] for p, row in enumerate(jets) for jet in row]
        )
        matrix = cdist(track_points, cluster_points, metric=clamped_distance).astype(np.int64)
        track_present = np.array([t.valid for link in tracks for t in link])
        cluster_present = np.array([jet.valid for row in jets for jet in row])

        both = np.outer(track_present, cluster_present)
        assert np.array_equal(result.dr2[both], matrix[both])
        assert np.all(result.dr2[~both] == -1)

        eligible = np.where(cluster_present[None, :] & (matrix <= bank.dr2_link), matrix, np.iinfo(np.int64).max)
        nearest = np.argmin(eligible, axis=1)
        expected = np.where(track_present & (eligible.min(axis=1) < np.iinfo(np.int64).max), nearest, -1)
        assert np.array_equal(result.link, expected)


def test_phi_wrap():
    # Cluster at phi_f 140 and 4, tracks across the 143/0 edge
    jets = [[cluster(2, 17, 100), cluster(6, 0, 100)]]
    tracks = [[vertex_track(10, 20, 2), vertex_track(10, 52, 143)]]
    result = run(tracks, jets)
    assert result.dr2[0, 0] == 36
    assert result.dr2[1, 1] == 25
    assert result.dr2[0, 1] == 16 * 16 + 2 * 2
    assert result.link.tolist()[:2] == [0, 1]


def test_eta_clamp():
    jets = [[cluster(2, 0, 100)]]
    tracks = [[vertex_track(10, 100, 4), vertex_track(10, 36, 4), vertex_track(10, 37, 4), vertex_track(10, 1000, 80)]]
    result = run(tracks, jets, bank=Bank(dr2_link=255))
    assert result.dr2[:4, 0].tolist() == [256, 256, 256, 512]
    assert result.link.tolist()[:4] == [-1, -1, -1, -1]
    assert run([[vertex_track(10, 35, 4)]], jets, bank=Bank(dr2_link=255)).link[0] == 0


def test_eta_offset():
    jets = [[cluster(0, 3, 50)], [cluster(0, 3, 50)]]
    result = run([[vertex_track(10, 8 * 114 + 4, 28)]], jets, bank=Bank(eta_offset=[0, 114, 0, 0]), num_calo=2)
    assert result.cluster_eta[0] == 4 and result.cluster_eta[6] == 916
    assert result.link[0] == 6 and result.dr2[0, 6] == 0


def test_lower_cluster_wins_tie():
    # Clusters 1 and 4 at dr2 64 from the track, cluster 0 out of reach
    jets = [[cluster(10, 0, 50), cluster(2, 0, 50), Jet(), Jet(), cluster(4, 0, 50)]]
    tracks = [[vertex_track(10, 28, 4)]]
    result = run(tracks, jets)
    assert result.dr2[0, 1] == result.dr2[0, 4] == 64
    assert result.link[0] == 1
    assert run(tracks, jets, bank=Bank(dr2_link=63)).link[0] == -1


def test_absent_cluster_not_linked():
    jets = [[Jet(False, 2, 0, 50), cluster(3, 0, 50)]]
    result = run([[vertex_track(10, 20, 4)]], jets)
    assert result.link[0] == 1 and result.dr2[0, 1] == 64
