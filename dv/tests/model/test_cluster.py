# =============================================================================
# test_cluster.py : pileup, windows, seeds, veto and sort by hand
# =============================================================================
import numpy as np

from pjt_model import RECIPROCAL, cluster, patches

RINGS = 14
SECTORS = 18


def one(ecal, hcal=None, threshold=16, fraction=64):
    ecal = np.asarray(ecal)[None]
    hcal = np.zeros_like(ecal) if hcal is None else np.asarray(hcal)[None]
    result = cluster(ecal, hcal, [threshold], [fraction])
    return {key: value[0] for key, value in result.items()}


def empty_map():
    return np.zeros((RINGS, SECTORS), dtype=np.int64)


def jets(result):
    return [
        (int(result["eta"][j]), int(result["phi"][j]), int(result["et"][j]), bool(result["veto"][j]))
        for j in range(6)
        if result["valid"][j]
    ]


# -----------------------------------------------------------------------------
# Pileup
# -----------------------------------------------------------------------------
def test_reciprocal_table():
    expected = [0, 4096, 2048, 1365, 1024, 819, 683, 585, 512, 455, 410, 372, 341, 315, 293, 273, 256, 241, 228]
    assert RECIPROCAL.tolist() == expected


def test_ring_mean_and_channel_split():
    ecal = empty_map()
    hcal = empty_map()
    # Ring 3: seven quiet regions sum to 35, mean (35 * 585 + 2048) >> 12 = 5
    ecal[3, :7] = [2, 3, 4, 5, 6, 7, 1]
    hcal[3, :7] = [1, 1, 1, 1, 1, 1, 1]
    ecal[3, 7:] = 20
    ecal[3, 9] = 3
    hcal[3, 9] = 30
    result = one(ecal, hcal)
    assert result["mean"][3] == (35 * 585 + 2048) >> 12 == 5
    assert result["energy"][3, 0] == 0
    assert result["energy"][3, 7] == 15
    # ECAL 3 below the mean of 5 takes the remainder of 2 from HCAL
    assert result["ecal"][3, 9] == 0
    assert result["hcal"][3, 9] == 28
    assert np.array_equal(result["ecal"] + result["hcal"], result["energy"])


def test_all_below_threshold_ring():
    ecal = empty_map()
    ecal[2, :] = 10
    ecal[2, 0] = 1
    result = one(ecal)
    # sum 171 over 18, R[18] = 228, (171 * 228 + 2048) >> 12 = 10
    assert result["mean"][2] == 10
    assert result["energy"][2].tolist() == [0] * 18


# -----------------------------------------------------------------------------
# Windows and seeds
# -----------------------------------------------------------------------------
def test_jet_straddling_phi_zero():
    ecal = empty_map()
    ecal[5, 17] = 30
    ecal[5, 0] = 50
    ecal[5, 1] = 20
    ecal[6, 17] = 25
    result = one(ecal)
    assert jets(result) == [(5, 0, 125, False)]
    assert result["sum3"][5, 17] == 105
    assert result["sum3"][4, 16] == 30
    assert result["sum3"][5, 2] == 20


def test_equal_ring_has_no_seed():
    ecal = empty_map()
    ecal[4, :] = 40
    result = one(ecal)
    assert not result["seed"].any()
    assert result["count"] == 0


def test_tie_rule_on_equal_neighbours():
    pairs = [((6, 3), (6, 4)), ((6, 3), (7, 3)), ((6, 3), (7, 4)), ((6, 4), (7, 3)), ((8, 17), (8, 0))]
    for winner, loser in pairs:
        ecal = empty_map()
        ecal[winner] = 50
        ecal[loser] = 50
        result = one(ecal)
        assert [j[:2] for j in jets(result)] == [winner], (winner, loser)


def test_saturated_map():
    full = np.full((RINGS, SECTORS), 255)
    result = one(full, full)
    assert result["mean"].tolist() == [0] * RINGS
    assert result["count"] == 0
    assert result["sum3"].max() == 9 * 510 < 1 << 13
    assert result["sum5"].max() == 25 * 510 < 1 << 14
    assert result["sum3"][0, 0] == 6 * 510


def test_eta_edges():
    ecal = empty_map()
    ecal[0, 4] = 100
    ecal[1, 4] = 20
    ecal[13, 9] = 90
    ecal[12, 10] = 20
    result = one(ecal)
    assert jets(result) == [(0, 4, 120, False), (13, 9, 110, False)]
    channel = patches(result["ecal"][None], result["hcal"][None], result["eta"][None, :2], result["phi"][None, :2])[0]
    assert channel[0, 0, :2].sum() == 0
    assert channel[0, 0, 2, 2] == 100
    assert channel[0, 0, 3, 2] == 20
    assert channel[1, 0, 3:].sum() == 0
    assert channel[1, 0, 1, 3] == 20


def test_fewer_than_six_and_sort_order():
    ecal = empty_map()
    ecal[9, 2] = 40
    ecal[3, 12] = 40
    ecal[3, 6] = 40
    ecal[11, 15] = 70
    result = one(ecal)
    assert result["count"] == 4
    assert jets(result) == [(11, 15, 70, False), (3, 6, 40, False), (3, 12, 40, False), (9, 2, 40, False)]


def test_seed_threshold_is_inclusive():
    ecal = empty_map()
    ecal[7, 7] = 24
    assert jets(one(ecal, threshold=24)) == [(7, 7, 24, False)]
    assert jets(one(ecal, threshold=25)) == []


# -----------------------------------------------------------------------------
# Veto
# -----------------------------------------------------------------------------
def test_veto_boundary():
    ecal = empty_map()
    ecal[6, 6] = 64
    ecal[8, 6] = 16
    # S = 64, T - S = 16, so 64 x 16 = 1024 against f x 64
    assert jets(one(ecal, fraction=16))[0] == (6, 6, 64, False)
    assert jets(one(ecal, fraction=15))[0] == (6, 6, 64, True)
    assert jets(one(ecal, fraction=255))[0] == (6, 6, 64, False)
