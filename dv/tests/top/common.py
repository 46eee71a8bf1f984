# =============================================================================
# common.py : helpers shared by the top-level tests
# =============================================================================
import os

import numpy as np

from pjt_tb import MapMaker, Scenario


def tag_build(dut):
    try:
        return int(dut.TAG_BUILD.value)
    except (AttributeError, TypeError, ValueError):
        return int(os.environ.get("TAG_BUILD", "0"))


def scenario(dut, name, crossings=12, **options):
    return Scenario(tag_build(dut), crossings, name=name, **options).finalize()


def quiet():
    """A map of low pileup noise only."""
    ecal, hcal = MapMaker.empty()
    ecal[:, ::3] = 2
    hcal[:, 1::4] = 1
    return ecal, hcal


def with_shower(base, eta, phi, energy, spread=0.3):
    ecal, hcal = base[0].copy(), base[1].copy()
    MapMaker.add_shower(ecal, hcal, eta, phi, energy, spread=spread)
    return ecal, hcal


def frame_of(board, n):
    """The frame of crossing n, by the header cycle planned for it."""
    from pjt_tb.stimulus import HEADER_DELAY

    cycle = board.scenario.start(n) + HEADER_DELAY[board.scenario.tag_build]
    for frame in board.frames:
        if frame[0] == cycle:
            return frame
    return None


def register_reads(board, offset):
    return [(cycle, value) for cycle, addr, value, slverr in board.recorder.reads if (addr & 0xFFC) == offset]


__all__ = ["np", "tag_build", "scenario", "quiet", "with_shower", "frame_of", "register_reads"]
