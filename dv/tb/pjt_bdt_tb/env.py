# =============================================================================
# env.py : environment and the test that runs one scenario
# =============================================================================
import cocotb
from pyuvm import ConfigDB, uvm_env, uvm_root, uvm_sequence, uvm_test

from .agents import (ApbAgent, ApbItem, InputAgent, InputBus, MarkerAgent, Recorder, ResetAgent, StreamItem,
                     Timebase, cycle_watchdog)
from .plan import access_cycles
from .scoreboard import Scoreboard

# Cycles allowed beyond the plan before the run counts as hung
WATCHDOG_MARGIN = 3000


def sizes(dut):
    """NUM_INPUTS from the port width, NUM_ENGINES from the top's parameter."""
    try:
        engines = int(dut.NUM_ENGINES.value)
    except (AttributeError, TypeError, ValueError) as error:
        raise RuntimeError("NUM_ENGINES is not visible on the top") from error
    return len(dut.in_valid), engines


# -----------------------------------------------------------------------------
# Sequences
# -----------------------------------------------------------------------------
class StreamSeq(uvm_sequence):
    def __init__(self, name, pins):
        super().__init__(name)
        self.pins = pins

    async def body(self):
        item = StreamItem("stream", self.pins)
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
class BdtEnv(uvm_env):
    def build_phase(self):
        scenario = self.cdb_get("scenario")
        self.reset = ResetAgent("reset", self)
        self.marker = MarkerAgent("marker", self)
        self.inputs = [InputAgent(f"input{p}", self) for p in range(scenario.num_inputs)]
        self.apb = ApbAgent("apb", self)
        self.recorder = Recorder("recorder", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        timebase = self.cdb_get("timebase")
        bus = InputBus(timebase.dut, [agent.driver for agent in self.inputs])
        timebase.drive_hooks.append(bus.drive)


class BdtTest(uvm_test):
    scenario = None

    def build_phase(self):
        self.dut = cocotb.top
        self.timebase = Timebase(self.dut)
        ConfigDB().set(None, "*", "timebase", self.timebase)
        ConfigDB().set(None, "*", "scenario", self.scenario)
        self.timebase.sample_hooks.extend(getattr(self.scenario, "probes", ()))
        self.env = BdtEnv("env", self)
        _RUN["test"] = self

    async def run_phase(self):
        self.raise_objection()
        scenario = self.scenario
        env = self.env
        timebase = self.timebase
        pins = scenario.pins

        # Reset is asserted before the first edge so that the bound checkers never see an unknown state
        self.dut.rst_n.value = 0
        self.dut.orbit_marker.value = 0
        self.dut.in_valid.value = 0
        self.dut.in_data.value = 0
        await StreamSeq("reset", pins["rst_n"]).start(env.reset.sequencer)
        await StreamSeq("marker", pins["orbit_marker"]).start(env.marker.sequencer)
        for p, agent in enumerate(env.inputs):
            await StreamSeq(f"input{p}", (pins["in_valid"][:, p], pins["in_data"][:, p])).start(agent.sequencer)
        timebase.start()
        limit = scenario.end_cycle + access_cycles(scenario.setup) + access_cycles(scenario.final) + WATCHDOG_MARGIN
        self.watchdog = cocotb.start_soon(cycle_watchdog(timebase, limit, scenario.name))

        # Set-up, which must end before the lock marker
        await timebase.sampled(scenario.setup_cycle - 1)
        await ApbSeq("setup", scenario.setup).start(env.apb.sequencer)
        if timebase.cycle >= scenario.lock_cycle - 2:
            raise RuntimeError(f"set-up ran to cycle {timebase.cycle}, past the lock marker in {scenario.lock_cycle}")

        # Planned accesses, then the read-back
        for cycle, ops in scenario.timed:
            await ApbSeq("timed", ops).start(env.apb.sequencer)
        await timebase.sampled(scenario.end_cycle)
        await ApbSeq("read-back", scenario.final).start(env.apb.sequencer)
        await timebase.sampled(timebase.cycle + 4)
        self.watchdog.cancel()
        self.drop_objection()

    def check_phase(self):
        board = self.env.scoreboard
        driver = self.env.apb.driver
        for text in driver.late:
            board.error(f"stimulus: {text}")
        accesses = self.env.recorder.accesses
        if len(accesses) != len(driver.issued):
            board.error(f"{len(driver.issued)} accesses issued, {len(accesses)} seen at the pins")
        for op, access in zip(driver.issued, accesses):
            op.access = access
        board.check(self.env.recorder, self.scenario)
        for check in self.scenario.checks:
            for text in check(board) or ():
                board.error(text)


_RUN = {}


async def run_scenario(dut, scenario):
    """Run one scenario on the top and fail on any difference from the model."""
    if scenario.lock_cycle is None:
        scenario.finalize()
    scenario.render()
    test = type(f"BdtTest_{scenario.name}", (BdtTest,), {"scenario": scenario})
    _RUN.clear()
    await uvm_root().run_test(test)
    board = _RUN["test"].env.scoreboard
    for note in scenario.notes + board.notes:
        dut._log.info(note)
    if board.errors:
        raise AssertionError(f"{scenario.name}: {len(board.errors)} differences\n" + "\n".join(board.errors[:40]))
    return board
