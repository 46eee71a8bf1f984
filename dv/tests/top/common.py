# =============================================================================
# common.py : helpers shared by the top-level tests
# =============================================================================
import os

import numpy as np

from pjt_tb import MapMaker, Scenario
from pjt_tb.scoreboard import header_fields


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


def header_of(board, n):
    frame = frame_of(board, n)
    return header_fields(frame[1][0]) if frame else None


def expect_headers(table):
    def check(board):
        errors = []
        for n, fields in table.items():
            header = header_of(board, n)
            if header is None:
                errors.append(f"crossing {n}: no frame")
                continue
            for name, value in fields.items():
                if header[name] != value:
                    errors.append(f"crossing {n}: {name} {header[name]:#x}, expected {value:#x}")
        return errors

    return check
