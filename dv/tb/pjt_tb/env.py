# =============================================================================
# env.py : environment and the test that runs one scenario
# =============================================================================
import cocotb
from cocotb.triggers import ClockCycles, Timer
from pyuvm import ConfigDB, uvm_env, uvm_root, uvm_test

from .agents import ApbAgent, LinkAgent, MarkerAgent, Recorder, ResetAgent, Timebase
from .scoreboard import Scoreboard
from .sequences import ApbSeq, StreamSeq, readback_ops
from .stimulus import DRAIN, RESET_CYCLES

SETTLE = 40

# Cycles allowed beyond the scenario before the run counts as hung
WATCHDOG_MARGIN = 2000


class PjtEnv(uvm_env):
    def build_phase(self):
        self.links = LinkAgent("links", self)
        self.marker = MarkerAgent("marker", self)
        self.reset = ResetAgent("reset", self)
        self.apb = ApbAgent("apb", self)
        self.recorder = Recorder("recorder", self)
        self.scoreboard = Scoreboard("scoreboard", self)


class PjtTest(uvm_test):
    scenario = None

    def build_phase(self):
        self.dut = cocotb.top
        self.timebase = Timebase(self.dut)
        ConfigDB().set(None, "*", "timebase", self.timebase)
        self.timebase.sample_hooks.extend(getattr(self.scenario, "probes", ()))
        self.env = PjtEnv("env", self)
        self.readback_from = None
        _RUN["test"] = self

    async def run_phase(self):
        self.raise_objection()
        scenario = self.scenario
        env = self.env
        timebase = self.timebase

        # Falling reset edge before the first clock edge, whatever the start state
        self.dut.rst_n.value = 1
        await Timer(1, "ps")
        self.dut.rst_n.value = 0
        await timebase.start()
        env.apb.driver.start_master()
        await StreamSeq("links", scenario).start(env.links.sequencer)
        await StreamSeq("marker", scenario).start(env.marker.sequencer)
        await StreamSeq("reset", scenario).start(env.reset.sequencer)

        # Set-up ahead of the first lock
        await timebase.at_sample(RESET_CYCLES + 4)
        await ApbSeq("setup", scenario.setup).start(env.apb.sequencer)
        first_marker = scenario.marker_cycle(scenario.segments[0]["first"])
        if timebase.cycle >= first_marker - 2:
            raise RuntimeError(f"set-up ran to cycle {timebase.cycle}, past the lock marker {first_marker}")

        # Timed accesses, then the register read-back after the final resync
        timed = sorted(scenario.timed, key=lambda op: op.cycle)
        await ApbSeq("timed", timed).start(env.apb.sequencer)
        await timebase.at_sample(max(timebase.cycle, scenario.end_cycle) + DRAIN + SETTLE)
        self.readback_from = timebase.cycle + 1
        await ApbSeq("readback", readback_ops()).start(env.apb.sequencer)
        await timebase.at_sample(timebase.cycle + 4)
        self.drop_objection()

    def check_phase(self):
        self.env.scoreboard.check(self.env.recorder, self.scenario, self.readback_from,
                                  self.scenario.checks)


_RUN = {}


async def cycle_watchdog(dut, limit):
    await ClockCycles(dut.clk, limit)
    raise TimeoutError(f"cycle watchdog: the scenario ran past {limit} cycles")


async def run_scenario(dut, scenario):
    """Run one scenario on the top level and fail on any mismatch."""
    scenario.finish()
    test = type(f"PjtTest_{scenario.name}", (PjtTest,), {"scenario": scenario})
    _RUN.clear()
    limit = scenario.end_cycle + DRAIN + SETTLE + WATCHDOG_MARGIN
    watchdog = cocotb.start_soon(cycle_watchdog(dut, limit))
    await uvm_root().run_test(test)
    watchdog.cancel()
    board = _RUN["test"].env.scoreboard
    for note in board.notes:
        dut._log.info(note)
    if board.errors:
        raise AssertionError(f"{scenario.name}: {len(board.errors)} mismatches\n" + "\n".join(board.errors[:40]))
    return board
