# =============================================================================
# test_event.py : hand-worked crossings through every rule of section 6
# =============================================================================
from events import cluster, run, vertex_track
from pjt_pf_model import Bank, Candidate, Jet, Track, encode_output_frame, expected_frame


def test_small_event():
    # Cluster 0 takes one track, cluster 1 has none, and one track is pile-up
    jets = [[cluster(2, 0, 100), cluster(8, 9, 40)]]
    tracks = [
        [vertex_track(30, 20, 5, z0=10, charge=1), vertex_track(12, 300, 70, z0=-10), vertex_track(8, 20, 4, z0=200)]
    ]
    result = run(tracks, jets)

    assert result.histogram[16] == 30 and result.histogram[15] == 12 and result.histogram[22] == 8
    assert result.vertex_bin == 16 and result.vertex_valid and result.vertex_z == 16
    assert result.from_vertex.tolist()[:3] == [True, True, False]
    assert result.link.tolist()[:3] == [0, -1, 0]
    assert result.track_sum[:2].tolist() == [38, 0]
    # Track 0 at dr2 1 and track 1 out of reach of cluster 0
    assert result.puppi_sum[:2].tolist() == [900 * 4096, 0]
    assert result.alpha[:2].tolist() == [8 * 22 + 6, 0]
    assert result.remainder[:2].tolist() == [62, 40]
    assert result.weighted_pt[:2].tolist() == [62, 40]

    assert [c.index for c in result.candidates] == [48, 49, 0, 1]
    assert result.candidates[2] == Candidate(True, False, True, 30, 20, 5, 10, 1, 0, 0)
    assert result.candidates[3] == Candidate(True, False, False, 12, 300, 70, -10, 0, 0, 1)
    assert result.candidates[0] == Candidate(True, True, True, 62, 20, 4, 256, 0, 0, 48)
    assert result.candidates[1] == Candidate(True, True, True, 40, 68, 76, 256, 0, 1, 49)
    assert (result.charged_count, result.neutral_count, result.ht, result.pileup_count) == (2, 2, 144, 1)


def test_equal_pt_lower_index_first():
    # Charged indices 2 and 15 and neutral index 48 + 6 all carry pT 50
    jets = [[], [cluster(13, 17, 50)]]
    tracks = [[Track(), Track(), vertex_track(50, 0, 0)], [Track()] * 3 + [vertex_track(50, 0, 0)]]
    result = run(tracks, jets, num_calo=2, num_track=2)
    assert [(c.index, c.pt) for c in result.candidates] == [(2, 50), (15, 50), (54, 50)]
    assert result.candidates[2].cluster == 6


def test_more_than_thirteen():
    tracks = [[vertex_track(100 + n, 0, 0) for n in range(12)], [vertex_track(100 + n, 0, 0) for n in range(12)]]
    jets = [[cluster(13, 9, 105 + j) for j in range(6)]]
    result = run(tracks, jets, num_track=2)
    assert result.charged_count == 24 and result.neutral_count == 6
    assert len(result.candidates) == 30 and result.overflow
    assert result.ht == 2 * sum(range(100, 112)) + sum(range(105, 111))
    everything = [(100 + n, n) for n in range(12)] + [(100 + n, 12 + n) for n in range(12)]
    everything += [(105 + j, 48 + j) for j in range(6)]
    expected = sorted(everything, key=lambda entry: (-entry[0], entry[1]))
    assert [(c.pt, c.index) for c in result.top13] == expected[:13]
    assert [c.index for c in result.top13[:5]] == [11, 23, 10, 22, 53]


def test_pt_cuts_and_quality():
    tracks = [[vertex_track(10, 0, 0, quality=3), vertex_track(9, 0, 0, quality=3), vertex_track(10, 0, 0, quality=2)]]
    result = run(tracks, bank=Bank(pt_min=10, quality_min=3))
    assert result.track_present.tolist()[:3] == [True, False, False]
    assert result.charged_count == 1


def test_all_cut():
    jets = [[cluster(2, 0, 60)]]
    tracks = [[vertex_track(10, 20, 4, quality=1)] * 12]
    result = run(tracks, jets, bank=Bank(quality_min=2))
    assert not result.track_present.any()
    assert not result.vertex_valid and result.vertex_bin == 0
    assert result.pileup_count == 0 and result.charged_count == 0
    assert result.track_sum[0] == 0 and result.puppi_sum[0] == 0
    assert [c.index for c in result.candidates] == [48]


def test_no_tracks():
    result = run([[]], [[cluster(2, 0, 60)]], bank=Bank(weight=[200] + [0] * 63))
    assert not result.vertex_valid and result.vertex_bin == 0
    assert result.alpha[0] == 0 and result.weight[0] == 200
    assert result.candidates[0].pt == (60 * 200 + 128) >> 8


def test_no_vertex():
    # Tracks link and fill track sums, but none is charged and no PUPPI sum forms
    jets = [[cluster(2, 0, 60)]]
    tracks = [[vertex_track(10, 20, 4), vertex_track(15, 20, 5)]]
    result = run(tracks, jets, bank=Bank(vertex_min=26))
    assert not result.vertex_valid and result.vertex_bin == 16
    assert result.link.tolist()[:2] == [0, 0]
    assert result.track_sum[0] == 25 and result.puppi_sum[0] == 0
    assert result.charged_count == 0 and result.pileup_count == 2
    assert [(c.index, c.pt) for c in result.candidates] == [(48, 35)]


def test_track_sum_above_energy():
    jets = [[cluster(2, 0, 30)]]
    tracks = [[vertex_track(20, 20, 4), vertex_track(20, 20, 4)]]
    result = run(tracks, jets)
    assert result.remainder[0] == -10
    assert result.weighted_pt[0] == 0
    assert [c.index for c in result.candidates] == [0, 1]


def test_neutral_min_boundary():
    jets = [[cluster(2, 0, 30), cluster(8, 0, 29)]]
    result = run([[]], jets, bank=Bank(neutral_min=30))
    assert [c.index for c in result.candidates] == [48]
    assert run([[]], jets, bank=Bank(neutral_min=30, puppi_min=31)).candidates == []


def test_saturated_track_sum():
    jets = [[cluster(2, 0, 8191)]]
    tracks = [[vertex_track(8191, 20, 4)] * 3]
    result = run(tracks, jets, bank=Bank(calo_scale=255))
    assert result.track_sum[0] == 16383
    assert result.energy[0] == 16318 and result.remainder[0] == -65
    assert result.neutral_count == 0 and result.charged_count == 3


def test_puppi_pt_cap_at_and_above():
    jets = [[cluster(2, 0, 100)]]
    at = run([[vertex_track(20, 20, 5)]], jets, bank=Bank(puppi_pt_cap=20, dr2_link=0))
    above = run([[vertex_track(21, 20, 5)]], jets, bank=Bank(puppi_pt_cap=20, dr2_link=0))
    assert at.puppi_sum[0] == above.puppi_sum[0] == 400 * 4096
    assert above.candidates[1].pt == 21


def test_masked_and_unread_inputs():
    jets = [[cluster(2, 0, 60)], [cluster(3, 0, 70)]]
    tracks = [[vertex_track(10, 20, 4)], [vertex_track(11, 20, 4)]]
    result = run(tracks, jets, bank=Bank(calo_mask=1, track_mask=2), num_calo=2, num_track=2)
    assert result.cluster_present.tolist() == [False] * 6 + [True] + [False] * 5
    assert result.track_present.tolist()[0] and not result.track_present.tolist()[12]
    unread = run(tracks, jets, num_calo=2, num_track=2, calo_read=[True, False], track_read=[False, True])
    assert unread.cluster_present.tolist()[:7] == [True] + [False] * 5 + [False]
    assert unread.track_present.tolist()[0] is False and unread.track_present.tolist()[12] is True


def test_absent_jet_ignores_other_bits():
    result = run([[]], [[Jet(False, 2, 0, 500), cluster(2, 0, 60)]])
    assert [c.index for c in result.candidates] == [49]


# -----------------------------------------------------------------------------
# Expected frames
# -----------------------------------------------------------------------------
def test_expected_frame_full():
    jets = [[cluster(2, 0, 100)]]
    tracks = [[vertex_track(30, 20, 5, z0=10, charge=1)]]
    result = run(tracks, jets)
    frame = expected_frame(0x10, False, 1, False, 0x2, 0x8, result)
    beats = encode_output_frame(frame)
    assert beats[0] == 0x10 | 1 << 14 | 1 << 15 | 0x2 << 16 | 0x8 << 20 | 16 << 24 | 1 << 29 | 1 << 35 | 100 << 40
    assert beats[1] == 1 | 1 << 1 | 1 << 2 | 70 << 3 | 20 << 17 | 4 << 27 | 256 << 35 | 48 << 51
    assert beats[2] == 1 | 1 << 2 | 30 << 3 | 20 << 17 | 5 << 27 | 10 << 35 | 1 << 45 | 0 << 51
    assert beats[3:] == [0] * 11


def test_expected_frame_empty():
    result = run([[vertex_track(30, 20, 5)]], [[cluster(2, 0, 100)]])
    frame = expected_frame(0xFFF, True, 0, True, 0x1, 0x0, result)
    beats = encode_output_frame(frame)
    assert beats[0] == 0xFFF | 1 << 12 | 1 << 13 | 1 << 16
    assert beats[1:] == [0] * 13
    assert encode_output_frame(expected_frame(0xFFF, True, 0, True, 0x1, 0x0, None)) == beats
