# =============================================================================
# test_puppi.py : RECIP table, PUPPI sums, alpha code and neutral weight
# =============================================================================
import math

import numpy as np

from events import cluster, run, vertex_track
from pjt_pf_model import Bank
from pjt_pf_model.event import RECIP, alpha_code, calibrated_energy, neutral_weight, puppi_term, weighted_pt


def test_recip_table():
    assert RECIP[1:4].tolist() == [4096, 2048, 1365]
    assert RECIP[255] == 16
    assert RECIP[64] == 64 and RECIP[100] == 40


def test_alpha_code_hand_cases():
    assert alpha_code(0) == 0
    assert alpha_code(1) == 8
    assert alpha_code(2) == 16
    assert alpha_code(3) == 20
    assert alpha_code(7) == 30
    assert alpha_code(8) == 32
    assert alpha_code(9) == 33
    assert alpha_code(15) == 39
    assert alpha_code(0x1A0) == 8 * 9 + 5
    assert alpha_code(2**32 - 1) == 263


def test_weight_lookup_clamps():
    bank = Bank(weight=list(range(64)), alpha_offset=0)
    assert neutral_weight(0, bank) == 0
    assert neutral_weight(63, bank) == 63
    assert neutral_weight(263, bank) == 63
    bank.alpha_offset = 200
    assert neutral_weight(199, bank) == 0
    assert neutral_weight(230, bank) == 30
    assert neutral_weight(263, bank) == 63
    bank.alpha_offset = 511
    assert neutral_weight(263, bank) == 0


def test_rounding():
    assert calibrated_energy(100, 200) == 156
    assert calibrated_energy(1, 64) == 1
    assert calibrated_energy(1, 63) == 0
    assert calibrated_energy(8191, 255) == 16318
    assert weighted_pt(3, 128) == 2
    assert weighted_pt(1, 127) == 0
    assert weighted_pt(1, 128) == 1
    assert weighted_pt(16383, 256) == 16383
    assert weighted_pt(16383, 0) == 0


def test_puppi_term_caps():
    bank = Bank(puppi_pt_cap=20, dr2_min=4)
    assert puppi_term(20, 0, bank) == 400 * 1024
    assert puppi_term(21, 3, bank) == 400 * 1024
    assert puppi_term(19, 5, bank) == 361 * 819
    assert puppi_term(255, 0, Bank()) == 255 * 255 * 4096 < 2**28


def test_float_cross_check():
    """Integer weighted pT against R w(A) with A from log2(S) in floating point.

    Bound: with A taken from the float mantissa the code is identical, and
    (R W + 128) >> 8 lies in (R W / 256 - 1/2, R W / 256 + 1/2]. The integer
    code also satisfies 8 log2(S) + 8 - 1.69 < A <= 8 log2(S) + 8, because
    the three bits below the leading one are a chord of log2(1 + m) that
    lies at most 0.0861 below it.
    """
    rng = np.random.default_rng(7)
    for _ in range(4000):
        bank = Bank(weight=[int(w) for w in rng.integers(0, 257, 64)], alpha_offset=int(rng.integers(0, 300)))
        s = int(rng.integers(1, 2**32)) >> int(rng.integers(0, 32))
        s = max(s, 1)
        r = int(rng.integers(1, 1 << 14))

        exponent = math.floor(math.log2(s))
        mantissa = s / 2.0**exponent - 1.0
        alpha_float = 8 * (exponent + 1) + math.floor(8 * mantissa)
        alpha = alpha_code(s)
        assert alpha == alpha_float
        assert 8 * math.log2(s) + 8 - 1.69 < alpha <= 8 * math.log2(s) + 8 + 1e-9

        weight = bank.weight[min(max(alpha_float - bank.alpha_offset, 0), 63)]
        exact = r * weight / 256.0
        result = weighted_pt(r, neutral_weight(alpha, bank))
        assert exact - 0.5 < result <= exact + 0.5


def test_sum_within_dr2_puppi_only():
    # Clusters at dr2 1, 65 and 81 from one vertex track
    jets = [[cluster(2, 0, 100), cluster(3, 0, 100), cluster(2, 1, 100)]]
    tracks = [[vertex_track(10, 20, 3)]]
    result = run(tracks, jets, bank=Bank(dr2_puppi=80, dr2_link=0))
    assert result.dr2[0, :3].tolist() == [1, 65, 81]
    assert result.puppi_sum[:3].tolist() == [100 * 4096, 100 * 63, 0]
    assert result.link[0] == -1
    floored = run(tracks, jets, bank=Bank(dr2_puppi=81, dr2_min=70))
    assert floored.puppi_sum[:3].tolist() == [100 * 58, 100 * 58, 100 * 50]


def test_pileup_tracks_add_nothing():
    jets = [[cluster(2, 0, 100)]]
    tracks = [[vertex_track(50, 20, 4, z0=0), vertex_track(50, 20, 4, z0=300)]]
    result = run(tracks, jets)
    assert result.from_vertex.tolist()[:2] == [True, False]
    assert result.puppi_sum[0] == 50 * 50 * 4096
    assert result.track_sum[0] == 100


def test_saturated_puppi_sum():
    # 17 terms of 255^2 x 4096 pass 2^32 - 1, and no track links at dr2 1
    jets = [[cluster(2, 0, 1000)]]
    tracks = [[vertex_track(300, 20, 5)] * 12, [vertex_track(255, 20, 5)] * 5]
    bank = Bank(weight=[256] * 63 + [77], dr2_link=0)
    result = run(tracks, jets, bank=bank, num_track=2)
    assert result.puppi_sum[0] == 2**32 - 1 and result.track_sum[0] == 0
    assert result.alpha[0] == 263 and result.weight[0] == 77
    assert result.weighted_pt[0] == (1000 * 77 + 128) >> 8


def test_weights_zero_and_one():
    jets = [[cluster(2, 0, 200)]]
    assert run([[]], jets, bank=Bank(weight=[0] + [256] * 63)).neutral_count == 0

    zero = run([[]], jets, bank=Bank(weight=[0] + [256] * 63, puppi_min=0))
    assert zero.neutral_count == 1 and zero.candidates[0].pt == 0 and zero.candidates[0].z0_weight == 0

    one = run([[]], jets)
    assert one.candidates[0].pt == 200 and one.candidates[0].z0_weight == 256
