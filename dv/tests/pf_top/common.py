# =============================================================================
# common.py : helpers shared by the correlator top-level tests
# =============================================================================
from cocotb.triggers import Event

from pjt_pf_tb import Scenario, header_fields, sizes
from pjt_pf_tb.agents import Timebase, resolve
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
class Transfer:
    """One APB transfer, with PWDATA of a read given per cycle of the transfer."""

    def __init__(self, write, addr, data=0, strb=0xF, read_pwdata=None, label=""):
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.read_pwdata = read_pwdata
        self.label = label or f"{'write' if write else 'read'} {addr:#05x}"
        self.setup = None
        self.ready = None
        self.prdata = None
        self.pslverr = None
        self.unknown = False
        self.pwdata_seen = []
        self.done = Event()

    def pwdata(self, index):
        """PWDATA in cycle index of the transfer, 0 being the setup cycle."""
        if self.write:
            return self.data
        return self.read_pwdata(index) if self.read_pwdata else 0

    @property
    def waits(self):
        return None if self.ready is None else self.ready - self.setup - 1


class PinRequester:
    """APB requester that sets every bus pin itself, cycle by cycle, from the timebase hooks."""

    def __init__(self, dut, timebase, limit=64):
        self.dut = dut
        self.limit = limit
        self.pending = []
        self.active = None
        timebase.drive_hooks.append(self.drive)
        timebase.sample_hooks.append(self.sample)

    async def run(self, transfer):
        self.pending.append(transfer)
        await transfer.done.wait()
        if transfer.ready is None:
            raise AssertionError(f"{transfer.label}: set up in cycle {transfer.setup}, apb_pready still low "
                                 f"{self.limit} cycles later")
        return transfer

    def drive(self, cycle):
        dut = self.dut
        if self.active is None and self.pending:
            self.active = self.pending.pop(0)
            self.active.setup = cycle
        transfer = self.active
        if transfer is None:
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
            dut.apb_paddr.value = 0
            dut.apb_pwdata.value = 0
            dut.apb_pstrb.value = 0
            dut.apb_pprot.value = 0
            return
        index = cycle - transfer.setup
        dut.apb_psel.value = 1
        dut.apb_penable.value = int(index > 0)
        dut.apb_pwrite.value = int(transfer.write)
        dut.apb_paddr.value = transfer.addr
        dut.apb_pwdata.value = transfer.pwdata(index)
        dut.apb_pstrb.value = transfer.strb if transfer.write else 0
        dut.apb_pprot.value = 0

    def sample(self, cycle):
        transfer = self.active
        if transfer is None:
            return
        transfer.pwdata_seen.append(resolve(self.dut.apb_pwdata)[0])
        if cycle == transfer.setup:
            return
        ready, _ = resolve(self.dut.apb_pready)
        if ready:
            transfer.ready = cycle
            transfer.prdata, data_unknown = resolve(self.dut.apb_prdata)
            transfer.pslverr, error_unknown = resolve(self.dut.apb_pslverr)
            transfer.unknown = data_unknown or error_unknown
        elif cycle - transfer.setup < self.limit:
            return
        self.active = None
        transfer.done.set()


def start_pins(dut):
    """Clock and reset of the top with idle inputs, for a test that drives the bus itself."""
    for name in ("calo_valid", "calo_data", "track_valid", "track_data", "orbit_marker", "apb_psel", "apb_penable",
                 "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot"):
        getattr(dut, name).value = 0

    # Reset is asserted before the first edge, as in the scenario runs
    dut.rst_n.value = 0
    timebase = Timebase(dut)

    def reset(cycle):
        dut.rst_n.value = int(not RESET_START <= cycle < RESET_START + RESET_CYCLES)

    timebase.drive_hooks.append(reset)
    bus = PinRequester(dut, timebase)
    timebase.start()
    return timebase, bus
