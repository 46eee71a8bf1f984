# =============================================================================
# agents.py : clock, pin drivers and output monitor
# =============================================================================
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from pjt_bdt_tb.agents import Access, ApbAgent, ApbItem
from pyuvm import uvm_component, uvm_driver, uvm_sequence_item, uvm_sequencer

from .stimulus import OUT_BEATS

PERIOD_PS = 1786


# -----------------------------------------------------------------------------
# Timebase
# -----------------------------------------------------------------------------
class Timebase:
    """Counts cycles from the first rising edge and runs the per-cycle hooks.

    Drive hooks run just after the edge that starts a cycle, so a value they
    write is sampled by the edge that ends it. Sample hooks run in the
    read-only phase of the same cycle and see that cycle's inputs and outputs.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = -1
        self.drive_hooks = []
        self.sample_hooks = []
        self.waiters = []

    def start(self):
        Clock(self.dut.clk, PERIOD_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(self._run())

    async def _run(self):
        cycle = 0
        edge = RisingEdge(self.dut.clk)
        settle = ReadOnly()
        while True:
            await edge
            self.cycle = cycle
            for hook in self.drive_hooks:
                hook(cycle)
            await settle
            for hook in self.sample_hooks:
                hook(cycle)
            if self.waiters:
                pending = []
                for target, event in self.waiters:
                    if target <= cycle:
                        event.set()
                    else:
                        pending.append((target, event))
                self.waiters = pending
            cycle += 1

    async def sampled(self, cycle):
        """Return in the read-only phase of the given cycle, or at once if it has passed."""
        if self.cycle >= cycle:
            return
        event = Event()
        self.waiters.append((cycle, event))
        await event.wait()


def resolve(handle):
    """Pin value as an integer, and whether it held X or Z."""
    value = handle.value
    try:
        return int(value), False
    except (ValueError, TypeError):
        text = str(value).lower()
        return int(text.replace("x", "0").replace("z", "0"), 2), True


# -----------------------------------------------------------------------------
# Pin streams
# -----------------------------------------------------------------------------
class StreamItem(uvm_sequence_item):
    def __init__(self, name, values):
        super().__init__(name)
        self.values = values


class StreamDriver(uvm_driver):
    """Plays planned per-cycle values on a set of pins, writing only on a change."""

    pins = ()
    idle = (0,)

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        self.handles = [getattr(self.dut, name) for name in self.pins]
        self.values = None
        self.last = [None] * len(self.pins)
        self.timebase.drive_hooks.append(self.drive)

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.values = item.values
            self.seq_item_port.item_done()

    def drive(self, cycle):
        values = self.values
        for index, handle in enumerate(self.handles):
            column = values[index] if values is not None else None
            value = column[cycle] if column is not None and cycle < len(column) else self.idle[index]
            if value != self.last[index]:
                handle.value = value
                self.last[index] = value


class ResetDriver(StreamDriver):
    pins = ("rst_n",)
    idle = (1,)


class MarkerDriver(StreamDriver):
    pins = ("orbit_marker",)


class CaloDriver(StreamDriver):
    pins = ("calo_valid", "calo_data")
    idle = (0, 0)


class TrackDriver(StreamDriver):
    pins = ("track_valid", "track_data")
    idle = (0, 0)


class StreamAgent(uvm_component):
    driver_type = StreamDriver

    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = self.driver_type("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class ResetAgent(StreamAgent):
    driver_type = ResetDriver


class MarkerAgent(StreamAgent):
    driver_type = MarkerDriver


class CaloAgent(StreamAgent):
    driver_type = CaloDriver


class TrackAgent(StreamAgent):
    driver_type = TrackDriver


# -----------------------------------------------------------------------------
# Monitor
# -----------------------------------------------------------------------------
class OutputFrame:
    __slots__ = ("header_cycle", "beats")

    def __init__(self, header_cycle, beats):
        self.header_cycle = header_cycle
        self.beats = beats


class Monitor(uvm_component):
    """Output frames and APB accesses cut from the pins, once per cycle."""

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.scenario = self.cdb_get("scenario")
        self.dut = self.timebase.dut
        self.rst_n = self.scenario.pins["rst_n"]
        self.out_valid = self.dut.out_valid
        self.out_data = self.dut.out_data
        self.psel = self.dut.apb_psel
        self.accesses = []
        self.problems = []
        self.frames = []
        self.cut = []
        self.partial = None
        self.open_access = None
        self.listeners = []
        self.timebase.sample_hooks.append(self.sample)

    def problem(self, text):
        if len(self.problems) < 40:
            self.problems.append(text)

    def sample(self, cycle):
        in_reset = cycle < len(self.rst_n) and not self.rst_n[cycle]
        valid, unknown = resolve(self.out_valid)
        data, data_unknown = resolve(self.out_data)
        if unknown or (valid and data_unknown):
            self.problem(f"cycle {cycle}: out_valid or out_data holds X or Z")
        if in_reset and valid:
            self.problem(f"cycle {cycle}: out_valid high while rst_n is low")
        if not valid and data:
            self.problem(f"cycle {cycle}: out_data {data:#x} with out_valid low")

        # Frames of 14 consecutive beats
        if valid:
            if self.partial is None:
                self.partial = OutputFrame(cycle, [])
            self.partial.beats.append(data)
            if len(self.partial.beats) == OUT_BEATS:
                frame = self.partial
                self.partial = None
                self.frames.append(frame)
                for listener in self.listeners:
                    listener(frame)
        elif self.partial is not None:
            frame = self.partial
            self.partial = None
            if in_reset:
                self.cut.append(frame)
            else:
                self.problem(f"cycle {cycle}: out_valid fell after {len(frame.beats)} beats of the frame from "
                             f"cycle {frame.header_cycle}")

        # APB accesses
        if not resolve(self.psel)[0]:
            self.open_access = None
            return
        dut = self.dut
        if not resolve(dut.apb_penable)[0]:
            self.open_access = Access(cycle, bool(resolve(dut.apb_pwrite)[0]), resolve(dut.apb_paddr)[0],
                                      resolve(dut.apb_pwdata)[0], resolve(dut.apb_pstrb)[0])
            self.accesses.append(self.open_access)
            return
        ready, ready_unknown = resolve(dut.apb_pready)
        if ready_unknown and not in_reset:
            self.problem(f"cycle {cycle}: apb_pready holds X or Z")
        if in_reset and ready:
            self.problem(f"cycle {cycle}: apb_pready high while rst_n is low")
        if ready and self.open_access is not None:
            access = self.open_access
            access.ready_cycle = cycle
            access.prdata, access.prdata_unknown = resolve(dut.apb_prdata)
            access.pslverr = resolve(dut.apb_pslverr)[0]
            self.open_access = None


# -----------------------------------------------------------------------------
# Watchdog
# -----------------------------------------------------------------------------
async def cycle_watchdog(timebase, limit, name):
    await timebase.sampled(limit)
    raise TimeoutError(f"{name}: cycle watchdog, the run passed cycle {limit} without finishing")
