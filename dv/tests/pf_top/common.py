# =============================================================================
# common.py : helpers shared by the correlator top-level tests
# =============================================================================
from pjt_apb_pins import start_requester
from pjt_pf_tb import Scenario, header_fields, sizes
from pjt_pf_tb.agents import Timebase
from pjt_pf_tb.stimulus import RESET_CYCLES, RESET_START


def scenario(dut, name, **options):
    num_calo, num_track = sizes(dut)
    return Scenario(num_calo, num_track, name, **options)


# -----------------------------------------------------------------------------
# Checks run after the run
# -----------------------------------------------------------------------------
def check_latency(crossings=None, minimum=1, expected=None):
    """Latency of every clean crossing equal to the figure of the size."""

    def check(board):
        run = board.scenario
        return board.check_latency(run.latency() if expected is None else expected, crossings, minimum)

    return check


def check_final(board):
    """Read-back of every register against the plan after the closing resync."""
    run = board.scenario
    errors = []
    for op in run.final:
        access = op.access
        if access is None or access.ready_cycle is None:
            errors.append(f"read-back of {op.addr:#05x}: did not complete")
            continue
        expected = run.expected_final(access.setup_cycle + 1)[op.addr]
        if access.pslverr or access.prdata != expected:
            errors.append(f"read-back of {op.addr:#05x}: {access.prdata:#x} PSLVERR {access.pslverr}, "
                          f"expected {expected:#x}")
    return errors[:16]


def expect_headers(table):
    """Header fields of listed crossings, as {b: {field: value}}."""

    def check(board):
        errors = []
        for b, values in sorted(table.items()):
            frame = board.matched.get(b)
            if frame is None:
                errors.append(f"crossing {b}: no frame")
                continue
            seen = header_fields(frame.beats[0])
            for name, value in values.items():
                if seen[name] != value:
                    errors.append(f"crossing {b} frame in cycle {frame.header_cycle}: {name} {seen[name]}, "
                                  f"expected {value}")
        return errors

    return check


def expect_empty(crossings):
    """EMPTY set on exactly the listed crossings among those that emitted a frame."""

    def check(board):
        seen = {b for b, frame in board.matched.items() if header_fields(frame.beats[0])["EMPTY"]}
        wanted = set(crossings)
        errors = []
        if seen != wanted:
            errors.append(f"EMPTY frames of crossings {sorted(seen)}, expected {sorted(wanted)}")
        return errors

    return check


def expect_responses(table):
    """(op, PSLVERR, read data or None) of planned accesses."""

    def check(board):
        errors = []
        for op, slverr, data in table:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
                continue
            if access.pslverr != slverr:
                errors.append(f"{op}: PSLVERR {access.pslverr}, expected {slverr}")
            if data is not None and access.prdata != data:
                errors.append(f"{op}: read {access.prdata:#010x}, expected {data:#010x}")
        return errors

    return check


def candidate_mix(board):
    """Notes on what the compared frames exercised."""
    run = board.scenario
    results = [prediction.result for prediction in run.predictions if not prediction.empty]
    charged = sum(result.charged_count for result in results)
    neutral = sum(result.neutral_count for result in results)
    overflow = sum(result.charged_count + result.neutral_count > 13 for result in results)
    vertex = sum(bool(result.vertex_valid) for result in results)
    board.notes.append(f"{len(results)} frames not EMPTY: {charged} charged and {neutral} neutral candidates, "
                       f"{overflow} with more than 13, {vertex} with a vertex")
    return []


# -----------------------------------------------------------------------------
# Pin-level APB requester
# -----------------------------------------------------------------------------
def start_pins(dut):
    """Clock and reset of the top with idle inputs, for a test that drives the bus itself."""
    dut.rst_n.value = 0
    timebase = Timebase(dut)
    bus = start_requester(dut, timebase, ("calo_valid", "calo_data", "track_valid", "track_data", "orbit_marker"),
                          lambda cycle: RESET_START <= cycle < RESET_START + RESET_CYCLES)
    timebase.start()
    return timebase, bus
