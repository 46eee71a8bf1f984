# =============================================================================
# blocks.py : input streams and register names for the block tests
# =============================================================================
from pjt_pf_model import cluster_frame_beats, groups, register_map, track_frame_beats
from pjt_pf_model.block import Block, Stimulus

CROSSING = 14
MARKER = 60
DELAY = 50
FIRST_START = MARKER + 1 + DELAY
TRACK_OFFSET = -20
CALO_OFFSET = -10

ADDR = {row.name: row.addr for row in register_map(4, 4).values()}


class Scenario:
    """One lock at MARKER with ALIGN_DELAY = DELAY and a frame per crossing and input.

    Frames are kept as beat lists keyed by (input, crossing) and placed at
    their header offset from s(b) when the run starts. A beat list may hold
    None for a cycle with valid low. bc(b) gives the bunch counter that the
    inputs send for crossing b.
    """

    def __init__(self, num_calo=2, num_track=2, crossings=10, orbit=None):
        self.num_calo = num_calo
        self.num_track = num_track
        self.crossings = crossings
        self.orbit = orbit
        self.cycles = self.header(crossings - 1) + CROSSING
        self.stimulus = Stimulus(num_calo, num_track, self.cycles)
        self.stimulus.write(5, ADDR["ALIGN_DELAY"], DELAY)
        self.stimulus.marker(MARKER)
        self.calo_offset = [CALO_OFFSET] * num_calo
        self.track_offset = [TRACK_OFFSET] * num_track
        self.calo_frames = {}
        self.track_frames = {}
        # Frames of crossings whose verdict falls after the run keep the slots busy
        self.last_frame = crossings + 8
        for b in range(self.last_frame):
            for p in range(num_calo):
                self.calo_frames[p, b] = cluster_frame_beats(self.bc(b), [])
            for t in range(num_track):
                self.track_frames[t, b] = track_frame_beats(self.bc(b), [])

    def bc(self, b):
        return b % self.orbit if self.orbit else b % 4096

    def start(self, b):
        return FIRST_START + CROSSING * b

    def header(self, b):
        return self.start(b) + 39 + groups(self.num_calo)

    def place(self):
        for (p, b), beats in self.calo_frames.items():
            self.put(self.stimulus.calo, self.stimulus.calo_low, p, self.start(b) + self.calo_offset[p], beats)
        for (t, b), beats in self.track_frames.items():
            self.put(self.stimulus.track, self.stimulus.track_low, t, self.start(b) + self.track_offset[t], beats)

    def put(self, drive, low, index, cycle, beats):
        for offset, beat in enumerate(beats):
            if not 0 <= cycle + offset < self.cycles:
                continue
            if beat is None:
                low(index, cycle + offset)
            else:
                drive(index, cycle + offset, [beat])

    def run(self, watch=(), block=None):
        self.place()
        block = block or Block(self.num_calo, self.num_track)
        return block.run(self.stimulus, watch)


def frame_at(result, cycle):
    """The 14 output beats from a header cycle, checked to be valid."""
    assert all(result.out_valid[cycle : cycle + CROSSING]), f"no frame at cycle {cycle}"
    return result.out_data[cycle : cycle + CROSSING]


def empty_header(bc, calo_bad=0, track_bad=0, epoch=1, orbit_start=False):
    return bc | 1 << 12 | int(orbit_start) << 13 | epoch << 14 | calo_bad << 16 | track_bad << 20


def plain_header(bc, epoch=1, orbit_start=False, calo_bad=0, track_bad=0):
    """Header of a frame with no candidates and no vertex, not EMPTY."""
    return bc | int(orbit_start) << 13 | epoch << 14 | calo_bad << 16 | track_bad << 20
