# =============================================================================
# test_vertex.py : z0 histogram, three-bin sums and the vertex rules
# =============================================================================
import numpy as np
import pytest

from events import run, vertex_track
from pjt_pf_model import Bank, Track


def random_tracks(rng, num_track):
    links = []
    for _ in range(num_track):
        links.append(
            [
                Track(
                    valid=bool(rng.random() < 0.7),
                    pt=int(rng.integers(1 << 13)),
                    eta=int(rng.integers(1024)),
                    phi=int(rng.integers(144)),
                    z0=int(rng.integers(-512, 512)),
                    charge=int(rng.integers(2)),
                    quality=int(rng.integers(8)),
                )
                for _ in range(12)
            ]
        )
    return links


@pytest.mark.parametrize("num_track", [1, 2, 4])
def test_against_numpy_histogram(num_track):
    rng = np.random.default_rng(11 + num_track)
    for _ in range(150):
        links = random_tracks(rng, num_track)
        bank = Bank(
            quality_min=int(rng.integers(3)),
            pt_min=int(rng.integers(500)),
            vertex_pt_cap=int(rng.integers(1, 1 << 13)),
            vertex_min=int(rng.integers(1, 40000)),
        )
        result = run(links, bank=bank, num_track=num_track)

        flat = [track for link in links for track in link]
        present = np.array([t.valid and t.quality >= bank.quality_min and t.pt >= bank.pt_min for t in flat])
        z0 = np.array([t.z0 for t in flat])
        weights = np.minimum(np.array([t.pt for t in flat]), bank.vertex_pt_cap)
        histogram, _ = np.histogram(z0[present], bins=32, range=(-512, 512), weights=weights[present])
        three_bin = np.convolve(histogram, [1, 1, 1], mode="same")
        # Largest sum, then the larger centre bin, then the lower bin
        vertex_bin = int(np.lexsort((-np.arange(32), histogram, three_bin))[-1])

        assert np.array_equal(result.track_present, present)
        assert np.array_equal(result.histogram, histogram.astype(np.int64))
        assert np.array_equal(result.three_bin, three_bin.astype(np.int64))
        assert result.vertex_bin == vertex_bin
        assert result.vertex_valid == (three_bin[vertex_bin] >= bank.vertex_min)
        z_pv = 32 * vertex_bin + 16 - 512
        expected = present & (np.abs(z0 - z_pv) <= bank.dz_max) & result.vertex_valid
        assert np.array_equal(result.from_vertex, expected)
        assert result.pileup_count == int(np.count_nonzero(present & ~expected))


def test_lower_bin_wins_tie():
    # Equal sums and centres in bins 5 and 20, each from one track
    tracks = [vertex_track(40, 0, 0, z0=32 * 20 - 512 + 3), vertex_track(40, 0, 0, z0=32 * 5 - 512 + 3)]
    result = run([tracks])
    assert result.three_bin[4] == result.three_bin[5] == result.three_bin[6] == 40
    assert result.vertex_bin == 5
    assert result.vertex_z == 32 * 5 + 16 - 512
    assert result.from_vertex.tolist()[:2] == [False, True]

    # Two equal neighbours tie on sum and centre, so the lower one wins
    pair = run([[vertex_track(40, 0, 0, z0=32 * 9 - 512), vertex_track(40, 0, 0, z0=32 * 10 - 512)]])
    assert pair.three_bin[9] == pair.three_bin[10] == 80
    assert pair.vertex_bin == 9


def test_histogram_edges():
    tracks = [vertex_track(30, 0, 0, z0=-512), vertex_track(30, 0, 0, z0=511), vertex_track(30, 0, 0, z0=-481)]
    result = run([tracks])
    assert result.histogram[0] == 60 and result.histogram[31] == 30
    assert result.three_bin[0] == 60 and result.three_bin[1] == 60 and result.three_bin[31] == 30
    assert result.vertex_bin == 0 and result.vertex_valid
    assert result.vertex_z == -496
    # -512 and -481 lie 16 and 15 from z_PV, 511 is pile-up
    assert result.from_vertex.tolist()[:3] == [True, False, True]
    assert result.pileup_count == 1

    upper = run([[vertex_track(30, 0, 0, z0=511), vertex_track(30, 0, 0, z0=480)]])
    assert upper.histogram[31] == 60 and upper.three_bin[30] == upper.three_bin[31] == 60
    assert upper.vertex_bin == 31 and upper.vertex_z == 496
    assert upper.from_vertex.tolist()[:2] == [True, True]


def test_dz_max_boundary():
    # One pT unit in bin 17 moves the vertex from the tie at bin 15 to bin 16
    bank = Bank(dz_max=10)
    tracks = [
        vertex_track(100, 0, 0, z0=16),
        vertex_track(5, 0, 0, z0=6),
        vertex_track(5, 0, 0, z0=5),
        vertex_track(5, 0, 0, z0=26),
        vertex_track(1, 0, 0, z0=40),
    ]
    result = run([tracks], bank=bank)
    assert result.three_bin[15:18].tolist() == [115, 116, 116]
    assert result.vertex_bin == 16 and result.vertex_z == 16
    assert result.from_vertex.tolist()[:5] == [True, True, False, True, False]


def test_single_bin_vertex_sits_on_its_bin():
    # A lone filled bin i ties W[i - 1], W[i] and W[i + 1], and its centre wins
    tracks = [vertex_track(50, 0, 0, z0=z0) for z0 in (0, 15, 16, 31)]
    result = run([tracks])
    assert result.histogram[16] == 200
    assert result.vertex_bin == 16 and result.vertex_z == 16
    assert result.from_vertex.tolist()[:4] == [True, True, True, True]


def test_vertex_pt_cap():
    bank = Bank(vertex_pt_cap=100)
    tracks = [vertex_track(100, 0, 0, z0=0), vertex_track(150, 0, 0, z0=0), vertex_track(99, 0, 0, z0=100)]
    result = run([tracks], bank=bank)
    assert result.histogram[16] == 200
    assert result.histogram[19] == 99


def test_vertex_min_and_no_tracks():
    result = run([[vertex_track(50, 0, 0, z0=0)]], bank=Bank(vertex_min=51))
    assert not result.vertex_valid and result.vertex_bin == 16
    assert result.charged_count == 0 and result.pileup_count == 1
    assert run([[vertex_track(50, 0, 0, z0=0)]], bank=Bank(vertex_min=50)).vertex_valid

    empty = run([[]])
    assert not empty.vertex_valid and empty.vertex_bin == 0
    assert empty.histogram.sum() == 0 and empty.pileup_count == 0
