# =============================================================================
# agents.py : clock, pin drivers, APB agent, recorder and watchdog
# =============================================================================
import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from pyuvm import uvm_component, uvm_driver, uvm_sequence_item, uvm_sequencer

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
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle = cycle
            for hook in self.drive_hooks:
                hook(cycle)
            await ReadOnly()
            for hook in self.sample_hooks:
                hook(cycle)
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
# Pin streams (reset, inputs, orbit marker)
# -----------------------------------------------------------------------------
class StreamItem(uvm_sequence_item):
    def __init__(self, name, pins):
        super().__init__(name)
        self.pins = pins


class StreamDriver(uvm_driver):
    """Plays a planned pin array, one entry per cycle."""

    idle = 0

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        self.pins = None
        self.timebase.drive_hooks.append(self.drive)

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.pins = item.pins
            self.seq_item_port.item_done()

    def value(self, cycle):
        if self.pins is None or cycle >= len(self.pins):
            return self.idle
        return self.pins[cycle]

    def drive(self, cycle):
        raise NotImplementedError


class ResetDriver(StreamDriver):
    idle = 1

    def drive(self, cycle):
        self.dut.rst_n.value = int(self.value(cycle))


class MarkerDriver(StreamDriver):
    def drive(self, cycle):
        self.dut.orbit_marker.value = int(self.value(cycle))


class InputDriver(StreamDriver):
    """One input's frames, as (valid, beat) per cycle, merged onto the shared pins by the bus."""

    def value(self, cycle):
        if self.pins is None or cycle >= len(self.pins[0]):
            return 0, 0
        return int(self.pins[0][cycle]), int(self.pins[1][cycle])

    def drive(self, cycle):
        pass


class InputBus:
    """Packs every input driver's beat into in_valid and in_data."""

    def __init__(self, dut, drivers):
        self.dut = dut
        self.drivers = drivers

    def drive(self, cycle):
        valid = 0
        data = 0
        for p, driver in enumerate(self.drivers):
            bit, beat = driver.value(cycle)
            valid |= bit << p
            data |= beat << (64 * p)
        self.dut.in_valid.value = valid
        self.dut.in_data.value = data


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


class InputAgent(StreamAgent):
    driver_type = InputDriver


# -----------------------------------------------------------------------------
# APB agent
# -----------------------------------------------------------------------------
class ApbItem(uvm_sequence_item):
    def __init__(self, name, op):
        super().__init__(name)
        self.op = op


class ApbDriver(uvm_driver):
    """Hands each access to the cocotbext-apb master, at its planned cycle if it has one.

    The master is built without PSLVERR, so it never raises on an error
    response. The recorder takes PSLVERR from the pins for the scoreboard.
    """

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        bus = ApbBus.from_prefix(self.dut, "apb", optional_signals=["penable", "pstrb", "pprot"])
        self.master = ApbMaster(bus, self.dut.clk, timeout_max=1000)
        self.master.return_int = True
        self.master.log.setLevel(logging.WARNING)
        self.late = []
        self.issued = []

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.issue(item.op)
            self.seq_item_port.item_done()

    async def issue(self, op):
        if op.cycle is not None:
            # The master starts an access at the edge after it is queued
            if self.timebase.cycle >= op.cycle:
                self.late.append(f"{op} planned for cycle {op.cycle}, bus free only in cycle "
                                 f"{self.timebase.cycle + 1}")
            await self.timebase.sampled(op.cycle - 1)
        self.issued.append(op)
        if op.write:
            await self.master.write(op.addr, op.data, strb=op.strb)
        else:
            op.result = await self.master.read(op.addr)


class ApbAgent(uvm_component):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = ApbDriver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


# -----------------------------------------------------------------------------
# Recorder
# -----------------------------------------------------------------------------
class Access:
    """An APB access as seen at the pins."""

    __slots__ = ("setup_cycle", "write", "addr", "wdata", "strb", "ready_cycle", "prdata", "pslverr",
                 "prdata_unknown")

    def __init__(self, setup_cycle, write, addr, wdata, strb):
        self.setup_cycle = setup_cycle
        self.write = write
        self.addr = addr
        self.wdata = wdata
        self.strb = strb
        self.ready_cycle = None
        self.prdata = None
        self.pslverr = None
        self.prdata_unknown = False

    def __repr__(self):
        kind = "write" if self.write else "read"
        data = f" {self.wdata:#010x} strb {self.strb:#x}" if self.write else ""
        return f"{kind} {self.addr:#06x}{data} set up in cycle {self.setup_cycle}"


class Recorder(uvm_component):
    """Every pin once per cycle, and the APB accesses cut from them."""

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        self.num_inputs = len(self.dut.in_valid)
        self.rst_n = []
        self.in_valid = []
        self.in_data = []
        self.orbit_marker = []
        self.out_valid = []
        self.out_data = []
        self.pready = []
        self.accesses = []
        self.unknown = []
        self.open_access = None
        self.live = False
        self.timebase.sample_hooks.append(self.sample)

    def pin(self, name, cycle, check=True):
        value, unknown = resolve(getattr(self.dut, name))
        if unknown and check and len(self.unknown) < 40:
            self.unknown.append(f"cycle {cycle}: {name} holds X or Z")
        return value

    def sample(self, cycle):
        self.rst_n.append(self.pin("rst_n", cycle))
        self.live = self.live or not self.rst_n[-1]
        live = self.live
        self.in_valid.append(self.pin("in_valid", cycle))
        self.in_data.append(self.pin("in_data", cycle))
        self.orbit_marker.append(self.pin("orbit_marker", cycle))
        self.out_valid.append(self.pin("out_valid", cycle, live))
        self.out_data.append(self.pin("out_data", cycle, live))
        psel = self.pin("apb_psel", cycle)
        penable = self.pin("apb_penable", cycle)
        pready = self.pin("apb_pready", cycle, live)
        self.pready.append(pready)
        if psel and not penable:
            self.open_access = Access(cycle, bool(self.pin("apb_pwrite", cycle)), self.pin("apb_paddr", cycle),
                                      self.pin("apb_pwdata", cycle), self.pin("apb_pstrb", cycle))
            self.accesses.append(self.open_access)
        elif psel and penable and pready and self.open_access is not None:
            access = self.open_access
            access.ready_cycle = cycle
            access.prdata, access.prdata_unknown = resolve(self.dut.apb_prdata)
            access.pslverr = self.pin("apb_pslverr", cycle)
            self.open_access = None

    @property
    def cycles(self):
        return len(self.rst_n)

    def beats(self):
        return [(cycle, data) for cycle, (valid, data) in enumerate(zip(self.out_valid, self.out_data)) if valid]


# -----------------------------------------------------------------------------
# Watchdog
# -----------------------------------------------------------------------------
async def cycle_watchdog(timebase, limit, name):
    await timebase.sampled(limit)
    raise TimeoutError(f"{name}: cycle watchdog, the run passed cycle {limit} without finishing")
