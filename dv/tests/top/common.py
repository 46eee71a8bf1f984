# =============================================================================
# common.py : helpers shared by the top-level tests
# =============================================================================
import os

import numpy as np
from cocotb.triggers import Timer

from pjt_apb_pins import start_requester
from pjt_tb import MapMaker, Scenario
from pjt_tb.agents import Timebase
from pjt_tb.scoreboard import header_fields
from pjt_tb.stimulus import RESET_CYCLES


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


def final_register(board, offset):
    reads = register_reads(board, offset)
    return reads[-1][1] if reads else None


__all__ = ["np", "tag_build", "scenario", "quiet", "with_shower", "frame_of", "register_reads", "final_register"]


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


# -----------------------------------------------------------------------------
# Counters of the reference model at a given cycle
# -----------------------------------------------------------------------------
COUNTER_LIMITS = {0x040: 0xFFFFFFFF, 0x044: 0xFFFFFFFF, 0x048: 0xFFFF, 0x04C: 0xFFFFFFFF}
LINK_COUNTER_BASES = {"crc": 0x100, "align": 0x180, "incomplete": 0x200}
LINK_COUNTER_LIMIT = 0xFFFF
STICKY_OFFSETS = {"crc": 0x030, "align": 0x034, "incomplete": 0x038}


def reference_block(board):
    """The model's block run on the recorded trace, kept on the scoreboard."""
    block = getattr(board, "reference_block", None)
    if block is None:
        from pjt_model import Block, Trace

        recorder = board.recorder
        valid, data = recorder.unpack_links()
        trace = Trace(np.array(recorder.rst_n, np.uint8), valid, data, np.array(recorder.marker, np.uint8),
                      list(recorder.writes))
        block = Block(bool(board.scenario.tag_build))
        block.run(trace)
        board.reference_block = block
    return block


def counters_at(board, cycle):
    """Counters and sticky flags as the model gives them to a read whose first access cycle is `cycle`."""
    block = reference_block(board)
    resets = np.nonzero(np.asarray(block.in_reset[:cycle]))[0]
    resets_floor = int(resets[-1]) if len(resets) else -1
    floor = max([resets_floor] + [clear for clear in block.counter_clears if resets_floor < clear < cycle])
    totals = {}
    for event_cycle, kind, detail in block.events:
        if floor < event_cycle < cycle:
            key = (kind, detail) if kind in LINK_COUNTER_BASES else kind
            totals[key] = totals.get(key, 0) + (detail if kind == "mac" else 1)
    values = {}
    for offset, kind in ((0x040, "crossing"), (0x044, "empty"), (0x048, "orbit"), (0x04C, "mac")):
        values[offset] = min(totals.get(kind, 0), COUNTER_LIMITS[offset])
    for kind, base in LINK_COUNTER_BASES.items():
        for link in range(18):
            values[base + 4 * link] = min(totals.get((kind, link), 0), LINK_COUNTER_LIMIT)
    for kind, offset in STICKY_OFFSETS.items():
        bits = 0
        for link in range(18):
            bit = 1 << link
            cleared = [c for c, k, m in block.sticky_clears if k == kind and m & bit and resets_floor < c < cycle]
            since = max(cleared) if cleared else resets_floor + 1
            if any(since <= c < cycle for c, k, m in block.sticky_sets if k == kind and m & bit):
                bits |= bit
        values[offset] = bits
    return values


def completed(op):
    """Cycle in which a timed access completed, or None."""
    return getattr(op, "done", None)


# -----------------------------------------------------------------------------
# Pin-level APB requester
# -----------------------------------------------------------------------------
async def start_pins(dut):
    """Clock and reset of the top with idle links, for a test that drives the bus itself."""
    # Falling reset edge before the first clock edge, as in the scenario runs
    dut.rst_n.value = 1
    await Timer(1, "ps")
    dut.rst_n.value = 0
    timebase = Timebase(dut)
    bus = start_requester(dut, timebase, ("link_valid", "link_data", "orbit_marker"),
                          lambda cycle: cycle < RESET_CYCLES)
    await timebase.start()
    return timebase, bus
