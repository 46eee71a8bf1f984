# =============================================================================
# events.py : small event builders for the correlator model tests
# =============================================================================
from pjt_pf_model import Bank, Jet, Track, process_crossing


def vertex_track(pt, eta, phi, z0=0, charge=0, quality=7):
    return Track(True, pt, eta, phi, z0, charge, quality)


def cluster(eta, phi, et):
    return Jet(True, eta, phi, et)


def run(tracks=(), jets=(), bank=None, num_calo=1, num_track=1, calo_read=None, track_read=None):
    """Process one crossing with tracks[t] and jets[p] given per input."""
    tracks = [list(link) for link in tracks] + [[] for _ in range(num_track - len(tracks))]
    jets = [list(row) for row in jets] + [[] for _ in range(num_calo - len(jets))]
    return process_crossing(
        bank or Bank(),
        num_calo,
        num_track,
        jets,
        tracks,
        calo_read if calo_read is not None else [True] * num_calo,
        track_read if track_read is not None else [True] * num_track,
    )
