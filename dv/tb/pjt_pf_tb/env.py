# =============================================================================
# env.py : environment and the test that runs one scenario
# =============================================================================
import time

import cocotb
from pyuvm import ConfigDB, uvm_env, uvm_root, uvm_sequence, uvm_test

from .agents import (ApbAgent, ApbItem, CaloAgent, MarkerAgent, Monitor, ResetAgent, StreamItem, Timebase,
                     TrackAgent, cycle_watchdog)
from .plan import access_cycles
from .scoreboard import Scoreboard

# Cycles allowed beyond the plan before the run counts as hung
WATCHDOG_MARGIN = 3000


def sizes(dut):
    """NUM_CALO and NUM_TRACK from the port widths."""
    return len(dut.calo_valid), len(dut.track_valid)


# -----------------------------------------------------------------------------
# Sequences
# -----------------------------------------------------------------------------
class StreamSeq(uvm_sequence):
    def __init__(self, name, values):
        super().__init__(name)
        self.values = values

    async def body(self):
        item = StreamItem("stream", self.values)
        await self.start_item(item)
        await self.finish_item(item)


class ApbSeq(uvm_sequence):
    def __init__(self, name, ops):
        super().__init__(name)
        self.ops = ops

    async def body(self):
        for op in self.ops:
            item = ApbItem(op.label or "access", op)
            await self.start_item(item)
            await self.finish_item(item)


# -----------------------------------------------------------------------------
# Environment and test
# -----------------------------------------------------------------------------
class PfEnv(uvm_env):
    def build_phase(self):
        self.reset = ResetAgent("reset", self)
        self.marker = MarkerAgent("marker", self)
        self.calo = CaloAgent("calo", self)
        self.track = TrackAgent("track", self)
        self.apb = ApbAgent("apb", self)
        self.monitor = Monitor("monitor", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.monitor.listeners.append(self.scoreboard.receive)


class PfTest(uvm_test):
    scenario = None

    def build_phase(self):
        self.dut = cocotb.top
        self.timebase = Timebase(self.dut)
        ConfigDB().set(None, "*", "timebase", self.timebase)
        ConfigDB().set(None, "*", "scenario", self.scenario)
        self.env = PfEnv("env", self)
        _RUN["test"] = self

    async def run_phase(self):
        self.raise_objection()
        scenario = self.scenario
        env = self.env
        timebase = self.timebase
        pins = scenario.pins

        # Reset is asserted before the first edge so that the bound checkers never see an unknown state
        dut = self.dut
        dut.rst_n.value = 0
        dut.orbit_marker.value = 0
        dut.calo_valid.value = 0
        dut.calo_data.value = 0
        dut.track_valid.value = 0
        dut.track_data.value = 0
        await StreamSeq("reset", (pins["rst_n"],)).start(env.reset.sequencer)
        await StreamSeq("marker", (pins["orbit_marker"],)).start(env.marker.sequencer)
        await StreamSeq("calo", (pins["calo_valid"], pins["calo_data"])).start(env.calo.sequencer)
        await StreamSeq("track", (pins["track_valid"], pins["track_data"])).start(env.track.sequencer)
        timebase.start()
        limit = scenario.end_cycle + access_cycles(scenario.setup) + access_cycles(scenario.final) + WATCHDOG_MARGIN
        self.watchdog = cocotb.start_soon(cycle_watchdog(timebase, limit, scenario.name))

        # Set-up, which must end before the lock marker
        await timebase.sampled(scenario.setup_cycle - 1)
        await ApbSeq("setup", scenario.setup).start(env.apb.sequencer)
        if timebase.cycle >= scenario.lock_cycle - 1:
            raise RuntimeError(f"set-up ran to cycle {timebase.cycle}, past the lock marker in {scenario.lock_cycle}")

        # Planned accesses, then the read-back
        for _, ops in scenario.timed:
            await ApbSeq("timed", ops).start(env.apb.sequencer)
        await timebase.sampled(scenario.end_cycle)
        await ApbSeq("read-back", scenario.final).start(env.apb.sequencer)
        await timebase.sampled(timebase.cycle + 4)
        self.watchdog.cancel()
        self.drop_objection()

    def check_phase(self):
        board = self.env.scoreboard
        board.check_accesses(self.env.monitor, self.env.apb.driver)
        board.finish(self.env.monitor)
        for check in self.scenario.checks:
            for text in check(board) or ():
                board.error(text)


_RUN = {}


async def run_scenario(dut, scenario):
    """Run one scenario on the top and fail on any difference from the model."""
    began = time.monotonic()
    if scenario.lock_cycle is None:
        scenario.finalize()
    scenario.render()
    planned = time.monotonic() - began
    test = type(f"PfTest_{scenario.name}", (PfTest,), {"scenario": scenario})
    _RUN.clear()
    await uvm_root().run_test(test)
    board = _RUN["test"].env.scoreboard
    board.notes.append(f"plan and model {planned:.1f} s, run {time.monotonic() - began - planned:.1f} s wall "
                       f"for {scenario.end_cycle} cycles")
    for note in scenario.notes + board.notes:
        dut._log.info(note)
    if board.errors:
        raise AssertionError(f"{scenario.name}: {len(board.errors)} differences\n" + "\n".join(board.errors[:40]))
    return board
