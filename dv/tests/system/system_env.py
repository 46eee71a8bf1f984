# =============================================================================
# system_env.py : environment, chained models and system checks
# =============================================================================
import cocotb
import numpy as np
from cocotbext.apb import ApbBus, ApbMaster
from pyuvm import ConfigDB, uvm_env, uvm_root, uvm_sequencer, uvm_test

import pjt_bdt_tb.agents as bdt_agents
import pjt_tb.agents as jet_agents
from pjt_bdt_model import Classifier, Record
from pjt_bdt_tb.env import ApbSeq
from pjt_bdt_tb.scoreboard import Scoreboard as ClassifierScoreboard
from pjt_bdt_tb.scoreboard import beat_difference, beat_fields, describe_beat, input_frames
from pjt_tb.scoreboard import Scoreboard as ProcessorScoreboard
from pjt_tb.scoreboard import header_fields, jet_fields
from pjt_tb.sequences import readback_ops

from system_plan import BUILDS, FIRST_ACCESS, INPUTS, convert

SHOWN = 8
BEAT_MASK = (1 << 64) - 1

# Cycles allowed beyond the plan before the run counts as hung
WATCHDOG_MARGIN = 3000

# Share of crossings that must carry a non-zero tag score and a decision bit
STIMULUS_SHARE = 0.25


# -----------------------------------------------------------------------------
# Processor pins behind a prefix
# -----------------------------------------------------------------------------
class PinView:
    """A processor's pins under its prefix, with the shared clock, reset and marker."""

    SHARED = ("clk", "rst_n", "orbit_marker")

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        if name in self.SHARED:
            return getattr(self._dut, name)
        return getattr(self._dut, f"{self._prefix}_{name}")


class ProcessorRecorder(jet_agents.Recorder):
    prefix = None

    def connect_phase(self):
        super().connect_phase()
        self.dut = PinView(self.timebase.dut, self.prefix)


class PrefixApbDriver(bdt_agents.ApbDriver):
    """The classifier testbench's APB driver on the bus of a given prefix."""

    prefix = "apb"

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        bus = ApbBus.from_prefix(self.dut, self.prefix, optional_signals=["penable", "pstrb", "pprot"])
        self.master = ApbMaster(bus, self.dut.clk, timeout_max=1000)
        self.master.return_int = True
        self.master.log.setLevel("WARNING")
        self.late = []
        self.issued = []


class PrefixApbAgent(bdt_agents.ApbAgent):
    prefix = "apb"

    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = PrefixApbDriver("driver", self)
        self.driver.prefix = self.prefix


# -----------------------------------------------------------------------------
# Pin stimulus
# -----------------------------------------------------------------------------
class Stimulus:
    """Reset, marker and both processors' links, one cycle per drive hook."""

    def __init__(self, dut, plan):
        self.dut = dut
        self.plan = plan
        self.links = [(getattr(dut, f"{build}_link_valid"), getattr(dut, f"{build}_link_data"))
                      for build in BUILDS]

    def idle(self):
        self.dut.rst_n.value = 0
        self.dut.orbit_marker.value = 0
        for valid, data in self.links:
            valid.value = 0
            data.value = 0

    def drive(self, cycle):
        timing = self.plan.processors[0]
        self.dut.rst_n.value = timing.rst_n(cycle)
        self.dut.orbit_marker.value = timing.marker(cycle)
        for scenario, (valid, data) in zip(self.plan.processors, self.links):
            bits, words = scenario.links(cycle)
            valid.value = bits
            data.value = words


# -----------------------------------------------------------------------------
# Environment and test
# -----------------------------------------------------------------------------
class SystemEnv(uvm_env):
    def build_phase(self):
        self.processor_apb = []
        self.processor_recorders = []
        self.processor_boards = []
        for build in BUILDS:
            agent = PrefixApbAgent(f"{build}_apb", self)
            agent.prefix = f"{build}_apb"
            recorder = ProcessorRecorder(f"{build}_recorder", self)
            recorder.prefix = build
            self.processor_apb.append(agent)
            self.processor_recorders.append(recorder)
            self.processor_boards.append(ProcessorScoreboard(f"{build}_scoreboard", self))
        self.apb = PrefixApbAgent("apb", self)
        self.recorder = bdt_agents.Recorder("recorder", self)
        self.scoreboard = ClassifierScoreboard("scoreboard", self)


class SystemTest(uvm_test):
    plan = None

    def build_phase(self):
        self.dut = cocotb.top
        self.timebase = bdt_agents.Timebase(self.dut)
        ConfigDB().set(None, "*", "timebase", self.timebase)
        self.stimulus = Stimulus(self.dut, self.plan)
        self.timebase.drive_hooks.append(self.stimulus.drive)
        self.env = SystemEnv("env", self)
        self.errors = []
        self.readback_from = [None] * INPUTS
        _RUN["test"] = self

    def error(self, text):
        if len(self.errors) < 200:
            self.errors.append(text)

    async def run_phase(self):
        self.raise_objection()
        plan = self.plan
        timebase = self.timebase

        # Reset is held from before the first edge, so the checkers never see an unknown state
        self.stimulus.idle()
        timebase.start()
        limit = max(plan.processor_readback, plan.classifier_readback) + WATCHDOG_MARGIN
        watchdog = cocotb.start_soon(bdt_agents.cycle_watchdog(timebase, limit, plan.name))
        buses = [cocotb.start_soon(self.processor_bus(p)) for p in range(INPUTS)]
        buses.append(cocotb.start_soon(self.classifier_bus()))
        for bus in buses:
            await bus
        await timebase.sampled(timebase.cycle + 4)
        watchdog.cancel()
        self.drop_objection()

    async def setup(self, name, agent, ops):
        await self.timebase.sampled(FIRST_ACCESS - 1)
        await ApbSeq(f"{name} set-up", ops).start(agent.sequencer)
        if self.timebase.cycle >= self.plan.lock_cycle - 2:
            self.error(f"stimulus: {name} set-up ran to cycle {self.timebase.cycle}, past the lock marker in "
                       f"cycle {self.plan.lock_cycle}")

    async def processor_bus(self, p):
        scenario = self.plan.processors[p]
        agent = self.env.processor_apb[p]
        await self.setup(BUILDS[p], agent, [convert(op) for op in scenario.setup])
        timed = sorted(scenario.timed, key=lambda op: op.cycle)
        await ApbSeq(f"{BUILDS[p]} timed", [convert(op) for op in timed]).start(agent.sequencer)
        await self.timebase.sampled(self.plan.processor_readback)
        self.readback_from[p] = self.timebase.cycle + 1
        await ApbSeq(f"{BUILDS[p]} read-back", [convert(op) for op in readback_ops()]).start(agent.sequencer)

    async def classifier_bus(self):
        plan = self.plan
        await self.setup("classifier", self.env.apb, plan.classifier.setup)
        await ApbSeq("classifier timed", plan.classifier_timed).start(self.env.apb.sequencer)
        await self.timebase.sampled(plan.classifier_readback)
        await ApbSeq("classifier read-back", plan.classifier_final).start(self.env.apb.sequencer)

    def check_phase(self):
        env = self.env
        plan = self.plan
        agents = env.processor_apb + [env.apb]
        recorders = env.processor_recorders + [env.recorder]
        for name, agent, recorder in zip(BUILDS + ("classifier",), agents, recorders):
            for text in agent.driver.late:
                self.error(f"stimulus: {name} access {text}")
            seen = len(recorder.accesses) if name == "classifier" else len(recorder.writes) + len(recorder.reads)
            if seen != len(agent.driver.issued):
                self.error(f"{name}: {len(agent.driver.issued)} accesses issued, {seen} seen at the pins")

        # Each processor against the jet model, then the classifier on its own pins
        for p, board in enumerate(env.processor_boards):
            scenario = plan.processors[p]
            board.check(env.processor_recorders[p], scenario, self.readback_from[p], scenario.checks)
        env.scoreboard.check(env.recorder, plan.classifier)

        # Both models chained, then the rules of the system
        self.check_chain()
        self.check_arrival()
        self.check_beats()
        self.check_stimulus()

    # -------------------------------------------------------------------------
    # Chained models
    # -------------------------------------------------------------------------
    def chained_record(self):
        """The classifier record with its inputs taken from the jet model's frames."""
        record = self.env.scoreboard.record
        cycles = len(record.rst_n)
        valid = np.zeros((cycles, INPUTS), np.uint8)
        data = np.zeros((cycles, INPUTS), np.uint64)
        for p, board in enumerate(self.env.processor_boards):
            for cycle, beats in board.result.frames:
                for index, beat in enumerate(beats):
                    if int(cycle) + index < cycles:
                        valid[int(cycle) + index, p] = 1
                        data[int(cycle) + index, p] = np.uint64(int(beat) & BEAT_MASK)
        return Record(num_inputs=INPUTS, in_valid=valid, in_data=data, orbit_marker=record.orbit_marker,
                      rst_n=record.rst_n, apb=record.apb)

    def check_chain(self):
        plan = self.plan
        board = self.env.scoreboard
        chained = self.chained_record()
        pins = board.record
        for p in range(INPUTS):
            differ = np.flatnonzero((chained.in_valid[:, p] != pins.in_valid[:, p])
                                    | (chained.in_data[:, p] != pins.in_data[:, p]))
            if differ.size:
                cycle = int(differ[0])
                self.error(f"chain: classifier input {p} ({BUILDS[p]}) differs from the jet model in {differ.size} "
                           f"cycles, first cycle {cycle}: pins {int(pins.in_valid[cycle, p])} "
                           f"{int(pins.in_data[cycle, p]):#018x}, model {int(chained.in_valid[cycle, p])} "
                           f"{int(chained.in_data[cycle, p]):#018x}")

        model = Classifier(num_inputs=INPUTS, num_engines=plan.num_engines)
        result = model.run(chained)
        self.chain_result = result
        expected = [(int(cycle), int(data)) for cycle, data in result.beats if int(cycle) >= board.first_reset]
        seen = board.beats
        if len(seen) != len(expected):
            self.error(f"chain: {len(seen)} decision beats, chained models give {len(expected)}")
        wrong = 0
        for index, ((cycle, data), (model_cycle, model_data)) in enumerate(zip(seen, expected)):
            if (cycle, data) == (model_cycle, model_data):
                continue
            wrong += 1
            if wrong <= SHOWN:
                where = f" (expected in cycle {model_cycle})" if cycle != model_cycle else ""
                self.error(f"chain: beat {index} in cycle {cycle}{where}: {beat_difference(data, model_data)}\n"
                           f"    seen     {describe_beat(data)}\n    expected {describe_beat(model_data)}")
        if wrong > SHOWN:
            self.error(f"chain: {wrong} of {min(len(seen), len(expected))} decision beats differ")
        self.notes.append(f"chained models: {len(expected)} decision beats, {wrong} differ from the classifier")

    # -------------------------------------------------------------------------
    # System rules
    # -------------------------------------------------------------------------
    def check_arrival(self):
        """Every processor frame at the classifier pins in its planned cycle, inside the window."""
        plan = self.plan
        recorder = self.env.recorder
        for p in range(INPUTS):
            frames = input_frames(recorder, p)
            expected = [(plan.header_cycle(p, n), plan.processors[p].bc(n)) for n in range(plan.crossings)]
            if frames != expected:
                missing = sorted(set(expected) - set(frames))[:SHOWN]
                extra = sorted(set(frames) - set(expected))[:SHOWN]
                self.error(f"{BUILDS[p]}: {len(frames)} frames at the classifier pins for {len(expected)} "
                           f"crossings; missing (cycle, BC) {missing}, unplanned {extra}")

    def check_beats(self):
        """One clean beat per crossing, at the specified latency, with the epoch of its orbit."""
        plan = self.plan
        board = self.env.scoreboard
        beats = board.beats
        if len(beats) != plan.crossings:
            self.error(f"classifier: {len(beats)} decision beats for {plan.crossings} crossings")
        frames = [input_frames(self.env.recorder, p) for p in range(INPUTS)]
        latencies = set()
        wrong = 0
        for n, (cycle, data) in enumerate(beats[:plan.crossings]):
            fields = beat_fields(data)
            expected = {"BC": plan.processors[0].bc(n), "EMPTY": 0, "DISABLED": 0, "BAD_MASK": 0,
                        "INPUT_MASK": 0, "ORBIT_START": int(n % plan.orbit == 0), "EPOCH": plan.epoch(n)}
            problems = [f"{name} {fields[name]} (expected {value})" for name, value in expected.items()
                        if fields[name] != value]
            if cycle != plan.start(n) + 4 + plan.latency() - plan.extra:
                problems.append(f"in cycle {cycle}, expected {plan.start(n) + 4 + plan.latency() - plan.extra}")
            headers = [max((header for header, bc in frames[p] if bc == fields["BC"] and header < cycle), default=None)
                       for p in range(INPUTS)]
            if None not in headers:
                latencies.add(cycle - max(headers) - 6)
            if problems:
                wrong += 1
                if wrong <= SHOWN:
                    self.error(f"classifier: crossing {n} beat: " + ", ".join(problems))
        if latencies != {plan.latency()}:
            self.error(f"classifier: latency {sorted(latencies)}, specified {plan.latency()}")
        self.notes.append(f"classifier latency {sorted(latencies)} cycles from the last jet beat of the later input")

    def check_stimulus(self):
        """The run must exercise the tag scores and the decision bits."""
        plan = self.plan
        board = self.env.processor_boards[1]
        scored = sum(any(jet_fields(beat)["score"] for beat in beats[1:]) for _, beats in board.frames)
        jets = sum(header_fields(beats[0])["jet_count"] for _, beats in board.frames)
        fields = [beat_fields(data) for _, data in self.env.scoreboard.beats]
        decisions = sorted({beat["DECISION"] for beat in fields})
        scores = [beat["SCORE"] for beat in fields]
        self.notes.append(f"tag frames with a non-zero score {scored} of {len(board.frames)} ({jets} jets), "
                          f"decision values {decisions}, scores from {min(scores, default=0)} to "
                          f"{max(scores, default=0)}")
        if scored < STIMULUS_SHARE * plan.crossings:
            self.error(f"stimulus: only {scored} tag frames carry a non-zero score")
        if len(decisions) < 3 or sum(bool(beat["DECISION"]) for beat in fields) < STIMULUS_SHARE * plan.crossings:
            self.error(f"stimulus: decision bits barely exercised, values {decisions}")

    @property
    def notes(self):
        return self.plan.notes


_RUN = {}


async def run_system(dut, plan):
    """Run one system plan and fail on any difference from the chained models or the rules."""
    plan.describe()
    test = type(f"SystemTest_{plan.name}", (SystemTest,), {"plan": plan})
    _RUN.clear()
    await uvm_root().run_test(test)
    run = _RUN["test"]
    env = run.env
    errors = []
    for name, board in zip(BUILDS + ("classifier",), env.processor_boards + [env.scoreboard]):
        for note in board.notes:
            dut._log.info(f"{name}: {note}")
        errors += [f"{name}: {text}" for text in board.errors]
    for note in plan.notes:
        dut._log.info(note)
    errors += run.errors
    if errors:
        raise AssertionError(f"{plan.name}: {len(errors)} differences\n" + "\n".join(errors[:60]))
    return run
