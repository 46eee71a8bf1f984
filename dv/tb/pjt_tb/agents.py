# =============================================================================
# agents.py : timebase, pin drivers, APB agent and recorder
# =============================================================================
import cocotb
from cocotb.clock import Clock
from cocotb.types import Logic
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from pyuvm import uvm_component, uvm_driver, uvm_sequence_item, uvm_sequencer

from .stimulus import LINKS

PERIOD_PS = 2000
SAMPLE_PS = 500


# -----------------------------------------------------------------------------
# Timebase
# -----------------------------------------------------------------------------
class Timebase:
    """Cycle c ends at the rising edge at origin + 2c + 1 ns.

    Inputs of cycle c are driven at origin + 2c ns, half a period after the
    edge that starts it, and every pin is sampled 0.5 ns later, so neither
    side races the edge.
    """

    def __init__(self, dut):
        self.dut = dut
        self.origin = None
        self.cycle = -1
        self.drive_hooks = []
        self.sample_hooks = []

    async def start(self):
        now = get_sim_time("ps")
        self.origin = (now // PERIOD_PS + 2) * PERIOD_PS
        await Timer(self.origin - now, "ps")
        Clock(self.dut.clk, PERIOD_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(self._run())

    async def _run(self):
        cycle = 0
        while True:
            for hook in self.drive_hooks:
                hook(cycle)
            await Timer(SAMPLE_PS, "ps")
            self.cycle = cycle
            for hook in self.sample_hooks:
                hook(cycle)
            await Timer(PERIOD_PS - SAMPLE_PS, "ps")
            cycle += 1

    async def _until(self, target):
        now = get_sim_time("ps")
        if target > now:
            await Timer(target - now, "ps")

    async def at_drive(self, cycle):
        """Just after the drive point of the cycle."""
        await self._until(self.origin + cycle * PERIOD_PS + SAMPLE_PS // 4)

    async def at_sample(self, cycle):
        """Just after the sample point of the cycle."""
        await self._until(self.origin + cycle * PERIOD_PS + SAMPLE_PS + SAMPLE_PS // 4)


def resolve(handle):
    value = handle.value
    if isinstance(value, Logic):
        return 1 if value == Logic("1") else 0
    # Parsed from the text, because the array's own resolution builds an
    # object per bit and dominates the run time of the long tests
    text = str(value).upper().replace("L", "0").replace("H", "1")
    try:
        return int(text, 2)
    except ValueError:
        return int(str(value).lower().replace("x", "0").replace("z", "0"), 2)


# -----------------------------------------------------------------------------
# Pin streams (deserializer, orbit marker, reset)
# -----------------------------------------------------------------------------
class StreamItem(uvm_sequence_item):
    def __init__(self, name, scenario):
        super().__init__(name)
        self.scenario = scenario


class StreamDriver(uvm_driver):
    """Plays one scenario's pins, one cycle per drive point."""

    def connect_phase(self):
        self.scenario = None
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        self.timebase.drive_hooks.append(self.drive)

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.scenario = item.scenario
            self.seq_item_port.item_done()

    def drive(self, cycle):
        raise NotImplementedError


class LinkDriver(StreamDriver):
    def drive(self, cycle):
        if self.scenario is None:
            self.dut.link_valid.value = 0
            self.dut.link_data.value = 0
            return
        valid, data = self.scenario.links(cycle)
        self.dut.link_valid.value = valid
        self.dut.link_data.value = data


class MarkerDriver(StreamDriver):
    def drive(self, cycle):
        self.dut.orbit_marker.value = self.scenario.marker(cycle) if self.scenario else 0


class ResetDriver(StreamDriver):
    def drive(self, cycle):
        self.dut.rst_n.value = self.scenario.rst_n(cycle) if self.scenario else 0


class StreamAgent(uvm_component):
    driver_type = StreamDriver

    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = self.driver_type("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class LinkAgent(StreamAgent):
    driver_type = LinkDriver


class MarkerAgent(StreamAgent):
    driver_type = MarkerDriver


class ResetAgent(StreamAgent):
    driver_type = ResetDriver


# -----------------------------------------------------------------------------
# APB agent
# -----------------------------------------------------------------------------
class ApbItem(uvm_sequence_item):
    def __init__(self, name, op):
        super().__init__(name)
        self.op = op


class ApbDriver(uvm_driver):
    """Untimed accesses go through the APB master, timed ones are driven raw."""

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        self.master = None

    def start_master(self):
        self.master = ApbMaster(ApbBus.from_prefix(self.dut, "apb"), self.dut.clk, timeout_max=400)
        self.master.return_int = True

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            op = item.op
            if op.cycle is None:
                if op.write:
                    await self.master.write(op.addr, op.data, strb=op.strobe)
                else:
                    op.result = await self.master.read(op.addr)
            else:
                await self.raw(op)
            self.seq_item_port.item_done()

    async def raw(self, op):
        bus = self.dut
        tb = self.timebase
        if tb.cycle >= op.cycle:
            if op.exact:
                raise RuntimeError(f"timed access {op.label} at cycle {op.cycle} planned too late")
            op.cycle = tb.cycle + 1
        await tb.at_drive(op.cycle)
        bus.apb_psel.value = 1
        bus.apb_penable.value = 0
        bus.apb_pwrite.value = int(op.write)
        bus.apb_paddr.value = op.addr
        bus.apb_pwdata.value = op.data if op.write else 0
        bus.apb_pstrb.value = op.strobe if op.write else 0
        bus.apb_pprot.value = 0
        await tb.at_drive(op.cycle + 1)
        bus.apb_penable.value = 1
        cycle = op.cycle + 1
        while True:
            await tb.at_sample(cycle)
            if resolve(bus.apb_pready):
                op.result = resolve(bus.apb_prdata)
                op.done = cycle
                break
            cycle += 1
            if cycle - op.cycle > 400:
                raise TimeoutError(f"timed access {op.label} at cycle {op.cycle} never completed")
        await tb.at_drive(cycle + 1)
        bus.apb_psel.value = 0
        bus.apb_penable.value = 0
        bus.apb_pwrite.value = 0
        bus.apb_paddr.value = 0
        bus.apb_pwdata.value = 0
        bus.apb_pstrb.value = 0


class ApbAgent(uvm_component):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = ApbDriver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


# -----------------------------------------------------------------------------
# Recorder
# -----------------------------------------------------------------------------
class Recorder(uvm_component):
    """Every cycle's pins, and the APB transfers completed in it."""

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        self.rst_n = []
        self.link_valid = []
        self.link_data = []
        self.marker = []
        self.out_valid = []
        self.out_data = []
        self.pready = []
        self.access = []
        self.writes = []
        self.reads = []
        self.write_errors = []
        self.errors = []
        self.timebase.sample_hooks.append(self.sample)

    def sample(self, cycle):
        dut = self.dut
        self.rst_n.append(resolve(dut.rst_n))
        self.link_valid.append(resolve(dut.link_valid))
        self.link_data.append(resolve(dut.link_data))
        self.marker.append(resolve(dut.orbit_marker))
        self.out_valid.append(resolve(dut.out_valid))
        self.out_data.append(resolve(dut.out_data))
        psel = resolve(dut.apb_psel)
        penable = resolve(dut.apb_penable)
        pready = resolve(dut.apb_pready)
        self.pready.append(pready)
        self.access.append(bool(psel and penable))
        if psel and penable and pready:
            addr = resolve(dut.apb_paddr)
            slverr = resolve(dut.apb_pslverr)
            if resolve(dut.apb_pwrite):
                self.writes.append((cycle, addr, resolve(dut.apb_pwdata), resolve(dut.apb_pstrb)))
                self.write_errors.append((cycle, addr, slverr))
            else:
                self.reads.append((cycle, addr, resolve(dut.apb_prdata), slverr))

    @property
    def cycles(self):
        return len(self.rst_n)

    def unpack_links(self):
        import numpy as np

        count = self.cycles
        valid = np.zeros((count, LINKS), dtype=bool)
        data = np.zeros((count, LINKS), dtype=np.uint32)
        for cycle in range(count):
            bits = self.link_valid[cycle]
            word = self.link_data[cycle]
            if bits:
                valid[cycle] = [(bits >> link) & 1 for link in range(LINKS)]
            if word:
                data[cycle] = [(word >> (32 * link)) & 0xFFFFFFFF for link in range(LINKS)]
        return valid, data
