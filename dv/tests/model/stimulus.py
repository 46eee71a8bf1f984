# =============================================================================
# stimulus.py : link traffic builder for the model tests
# =============================================================================
import numpy as np

from pjt_model import Trace, encode_frame

SECTORS = 18
RINGS = 14


def quiet_map():
    return np.zeros((2, RINGS, SECTORS), dtype=np.int64)


def build_trace(
    cycles,
    first_start,
    delay=0,
    orbit=None,
    skew=None,
    maps=None,
    reset_cycles=4,
    writes=(),
    corrupt=(),
    markers=None,
):
    """Links send back-to-back frames lined up with crossings that start at first_start.

    maps maps a crossing index b (0 is the first crossing of the orbit) to an
    (2, 14, 18) array of ECAL and HCAL bytes; corrupt lists (b, link) pairs
    whose CRC is broken. The bunch counter is b modulo orbit.
    """
    orbit = orbit or 4096
    skew = np.zeros(SECTORS, dtype=int) if skew is None else np.asarray(skew)
    maps = maps or {}
    corrupt = set(corrupt)
    rst_n = np.ones(cycles, dtype=bool)
    rst_n[:reset_cycles] = False
    valid = np.zeros((cycles, SECTORS), dtype=bool)
    data = np.zeros((cycles, SECTORS), dtype=np.uint32)
    for link in range(SECTORS):
        word0 = first_start - 2 - int(skew[link])
        first = -((word0 + RINGS - 1) // RINGS) + 0
        b = first
        while True:
            at = word0 + RINGS * b
            if at >= cycles:
                break
            if at >= 0 or at + RINGS > 0:
                region = maps.get(b, quiet_map())
                words = encode_frame(b % orbit, region[0, :, link], region[1, :, link], (b, link) in corrupt)
                for k, word in enumerate(words):
                    if 0 <= at + k < cycles:
                        valid[at + k, link] = True
                        data[at + k, link] = word
            b += 1
    marker = np.zeros(cycles, dtype=bool)
    if markers is None:
        markers = []
        m = first_start - 1 - delay
        while m < cycles:
            markers.append(m)
            m += RINGS * orbit
    for m in markers:
        if 0 <= m < cycles:
            marker[m] = True
    writes = list(writes)
    if delay:
        writes.insert(0, (reset_cycles + 3, 0x014, delay, 0xF))
    return Trace(rst_n, valid, data, marker, writes)
