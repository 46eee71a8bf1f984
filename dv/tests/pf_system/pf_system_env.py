# =============================================================================
# pf_system_env.py : environment, chained models and system checks
# =============================================================================
import logging

import cocotb
from cocotbext.apb import ApbBus, ApbMaster
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_root, uvm_sequencer, uvm_test

import pjt_bdt_tb.agents as bdt_agents
import pjt_tb.agents as jet_agents
from pjt_bdt_tb.env import ApbSeq
from pjt_bdt_tb.stimulus import read, write
from pjt_pf_model import Jet, encode_output_frame, expected_frame, process_crossing, verdict
from pjt_pf_model.frames import CANDIDATES, decode_candidate, decode_output_frame
from pjt_pf_model.registers import BLOCK_ID, BLOCK_VERSION
from pjt_pf_model.timing import CALO_HEADER_WINDOW, read_flags
from pjt_tb.scoreboard import Scoreboard as ProcessorScoreboard
from pjt_tb.scoreboard import header_fields, jet_fields
from pjt_tb.sequences import readback_ops

from pf_system_plan import FIRST_ACCESS, JET_BEATS, NUM_CALO, NUM_TRACK, READBACK, REGISTERS, TRACK_BEATS

SHOWN = 8
BEAT_MASK = (1 << 64) - 1
OUTPUT_BEATS = 1 + CANDIDATES

# Cycles allowed beyond the plan before the run counts as hung
WATCHDOG_MARGIN = 3000


def convert(op):
    """A jet processor access in the classifier testbench's access form."""
    return write(op.addr, op.data, op.strobe, op.cycle, op.label) if op.write else read(op.addr, op.cycle, op.label)


def describe_frame(beats):
    frame = decode_output_frame(beats)
    return (f"BC {frame.bc} EMPTY {int(frame.empty)} ORBIT_START {int(frame.orbit_start)} EPOCH {frame.epoch} "
            f"VERTEX_VALID {int(frame.vertex_valid)} VERTEX_BIN {frame.vertex_bin} masks "
            f"{frame.calo_bad_mask:#x}/{frame.track_bad_mask:#x} counts {frame.charged_count}/"
            f"{frame.neutral_count} HT {frame.ht}")


def describe_beat(beat, index):
    if index == 0:
        return f"{beat:#018x}"
    fields = decode_candidate(beat)
    return (f"{beat:#018x} (pt {fields.pt} eta {fields.eta} phi {fields.phi} neutral {int(fields.neutral)} "
            f"linked {int(fields.linked)} z0/W {fields.z0_weight} cluster {fields.cluster} index {fields.index})")


# -----------------------------------------------------------------------------
# Jet processor pins behind a prefix
# -----------------------------------------------------------------------------
class PinView:
    """The jet processor's pins under its prefix, with the shared clock, reset and marker."""

    SHARED = ("clk", "rst_n", "orbit_marker")

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        if name in self.SHARED:
            return getattr(self._dut, name)
        return getattr(self._dut, f"{self._prefix}_{name}")


class ProcessorRecorder(jet_agents.Recorder):
    def connect_phase(self):
        super().connect_phase()
        self.dut = PinView(self.timebase.dut, "cluster")


class PrefixApbDriver(bdt_agents.ApbDriver):
    """The classifier testbench's APB driver on the bus of a given prefix."""

    prefix = "apb"

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        bus = ApbBus.from_prefix(self.dut, self.prefix, optional_signals=["penable", "pstrb", "pprot"])
        self.master = ApbMaster(bus, self.dut.clk, timeout_max=1000)
        self.master.return_int = True
        self.master.log.setLevel(logging.WARNING)
        self.late = []
        self.issued = []


class PrefixApbAgent(bdt_agents.ApbAgent):
    prefix = "apb"

    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = PrefixApbDriver("driver", self)
        self.driver.prefix = self.prefix


# -----------------------------------------------------------------------------
# Correlator recorder
# -----------------------------------------------------------------------------
class CorrelatorRecorder(uvm_component):
    """The correlator's pins once per cycle, and its APB accesses."""

    def connect_phase(self):
        self.timebase = self.cdb_get("timebase")
        self.dut = self.timebase.dut
        self.calo_valid = []
        self.calo_data = []
        self.out_valid = []
        self.out_data = []
        self.accesses = []
        self.unknown = []
        self.open_access = None
        self.live = False
        self.timebase.sample_hooks.append(self.sample)

    def pin(self, name, cycle, check=True):
        value, unknown = bdt_agents.resolve(getattr(self.dut, name))
        if unknown and check and len(self.unknown) < 40:
            self.unknown.append(f"cycle {cycle}: {name} holds X or Z")
        return value

    def sample(self, cycle):
        self.live = self.live or not self.pin("rst_n", cycle)
        self.calo_valid.append(self.pin("calo_valid", cycle, self.live))
        self.calo_data.append(self.pin("calo_data", cycle, self.live))
        self.out_valid.append(self.pin("out_valid", cycle, self.live))
        self.out_data.append(self.pin("out_data", cycle, self.live))
        psel = self.pin("apb_psel", cycle)
        penable = self.pin("apb_penable", cycle)
        pready = self.pin("apb_pready", cycle, self.live)
        if psel and not penable:
            self.open_access = bdt_agents.Access(cycle, bool(self.pin("apb_pwrite", cycle)),
                                                 self.pin("apb_paddr", cycle), self.pin("apb_pwdata", cycle),
                                                 self.pin("apb_pstrb", cycle))
            self.accesses.append(self.open_access)
        elif psel and penable and pready and self.open_access is not None:
            access = self.open_access
            access.ready_cycle = cycle
            access.prdata, access.prdata_unknown = bdt_agents.resolve(self.dut.apb_prdata)
            access.pslverr = self.pin("apb_pslverr", cycle)
            self.open_access = None

    def calo_frames(self):
        """(first cycle, beats) of every run of calo_valid high."""
        frames = []
        cycle = 0
        count = len(self.calo_valid)
        while cycle < count:
            if not self.calo_valid[cycle]:
                cycle += 1
                continue
            end = cycle
            while end < count and self.calo_valid[end]:
                end += 1
            frames.append((cycle, self.calo_data[cycle:end]))
            cycle = end
        return frames


# -----------------------------------------------------------------------------
# Pin stimulus
# -----------------------------------------------------------------------------
class Stimulus:
    """Reset, marker, the jet processor's links and both track links, one cycle per drive hook."""

    def __init__(self, dut, plan):
        self.dut = dut
        self.plan = plan

    def idle(self):
        self.dut.rst_n.value = 0
        self.dut.orbit_marker.value = 0
        self.dut.cluster_link_valid.value = 0
        self.dut.cluster_link_data.value = 0
        self.dut.track_valid.value = 0
        self.dut.track_data.value = 0

    def drive(self, cycle):
        processor = self.plan.processor
        self.dut.rst_n.value = processor.rst_n(cycle)
        self.dut.orbit_marker.value = processor.marker(cycle)
        bits, words = processor.links(cycle)
        self.dut.cluster_link_valid.value = bits
        self.dut.cluster_link_data.value = words
        valid = 0
        data = 0
        for t in range(NUM_TRACK):
            bit, beat = self.plan.track_beat(t, cycle)
            valid |= bit << t
            data |= beat << (64 * t)
        self.dut.track_valid.value = valid
        self.dut.track_data.value = data


# -----------------------------------------------------------------------------
# Environment and test
# -----------------------------------------------------------------------------
class PfSystemEnv(uvm_env):
    def build_phase(self):
        self.processor_apb = PrefixApbAgent("cluster_apb", self)
        self.processor_apb.prefix = "cluster_apb"
        self.processor_recorder = ProcessorRecorder("cluster_recorder", self)
        self.processor_board = ProcessorScoreboard("cluster_scoreboard", self)
        self.apb = PrefixApbAgent("apb", self)
        self.recorder = CorrelatorRecorder("recorder", self)


class PfSystemTest(uvm_test):
    plan = None

    def build_phase(self):
        self.dut = cocotb.top
        self.timebase = bdt_agents.Timebase(self.dut)
        ConfigDB().set(None, "*", "timebase", self.timebase)
        self.stimulus = Stimulus(self.dut, self.plan)
        self.timebase.drive_hooks.append(self.stimulus.drive)
        self.env = PfSystemEnv("env", self)
        self.errors = []
        self.readback_from = None
        self.expected = {}
        self.results = {}
        self.moved = []
        _RUN["test"] = self

    def error(self, text):
        if len(self.errors) < 200:
            self.errors.append(text)

    async def run_phase(self):
        self.raise_objection()
        plan = self.plan
        timebase = self.timebase

        # Hold reset from time zero, so the bound checkers never sample unknown state
        self.stimulus.idle()
        timebase.start()
        limit = max(plan.processor_readback, plan.readback) + WATCHDOG_MARGIN
        watchdog = cocotb.start_soon(bdt_agents.cycle_watchdog(timebase, limit, plan.name))
        buses = [cocotb.start_soon(self.processor_bus()), cocotb.start_soon(self.correlator_bus())]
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

    async def processor_bus(self):
        scenario = self.plan.processor
        agent = self.env.processor_apb
        await self.setup("jet processor", agent, [convert(op) for op in scenario.setup])
        timed = sorted(scenario.timed, key=lambda op: op.cycle)
        await ApbSeq("jet processor timed", [convert(op) for op in timed]).start(agent.sequencer)
        await self.timebase.sampled(self.plan.processor_readback)
        self.readback_from = self.timebase.cycle + 1
        await ApbSeq("jet processor read-back", [convert(op) for op in readback_ops()]).start(agent.sequencer)

    async def correlator_bus(self):
        plan = self.plan
        await self.setup("correlator", self.env.apb, plan.setup)
        await ApbSeq("correlator timed", plan.timed).start(self.env.apb.sequencer)
        await self.timebase.sampled(plan.readback)
        await ApbSeq("correlator read-back", plan.final).start(self.env.apb.sequencer)

    def check_phase(self):
        env = self.env
        plan = self.plan
        processor = env.processor_recorder
        for name, agent, seen in (("jet processor", env.processor_apb, len(processor.writes) + len(processor.reads)),
                                  ("correlator", env.apb, len(env.recorder.accesses))):
            for text in agent.driver.late:
                self.error(f"stimulus: {name} access {text}")
            if seen != len(agent.driver.issued):
                self.error(f"{name}: {len(agent.driver.issued)} accesses issued, {seen} seen at the pins")
        for text in env.recorder.unknown:
            self.error(f"correlator: {text}")

        # Jet processor against its model, then the correlator against both models chained
        env.processor_board.check(processor, plan.processor, self.readback_from, plan.processor.checks)
        self.check_writes()
        self.check_chain()
        self.expect_frames()
        self.check_frames()
        self.check_latency()
        self.check_registers()
        self.check_stimulus()

    # -------------------------------------------------------------------------
    # Chained models
    # -------------------------------------------------------------------------
    def check_writes(self):
        """Every correlator write accepted, and the second bank written before the orbit that applies it."""
        plan = self.plan
        writes = [access for access in self.env.recorder.accesses if access.write]
        for access in writes:
            if access.pslverr or access.ready_cycle is None:
                self.error(f"correlator: {access} refused or not completed")
        if plan.second_cycle is not None:
            last = max((access.ready_cycle or 0) for access in writes
                       if plan.second_cycle - 1 <= access.setup_cycle < plan.resync_cycle - 1)
            if last >= plan.start(plan.orbit):
                self.error(f"stimulus: second bank completed in cycle {last}, not before s({plan.orbit}) = "
                           f"{plan.start(plan.orbit)}")

    def check_chain(self):
        """The correlator's cluster input equals the jet model's frames, cycle by cycle."""
        recorder = self.env.recorder
        frames = self.env.processor_board.result.frames
        cycles = len(recorder.calo_valid)
        valid = [0] * cycles
        data = [0] * cycles
        for cycle, beats in frames:
            for index, beat in enumerate(beats):
                if int(cycle) + index < cycles:
                    valid[int(cycle) + index] = 1
                    data[int(cycle) + index] = int(beat) & BEAT_MASK
        differ = [cycle for cycle in range(cycles)
                  if (valid[cycle], data[cycle]) != (recorder.calo_valid[cycle], recorder.calo_data[cycle])]
        if differ:
            cycle = differ[0]
            self.error(f"chain: cluster input differs from the jet model in {len(differ)} cycles, first cycle "
                       f"{cycle}: pins {recorder.calo_valid[cycle]} {recorder.calo_data[cycle]:#018x}, model "
                       f"{valid[cycle]} {data[cycle]:#018x}")
        self.model_frames = [(int(cycle), [int(beat) & BEAT_MASK for beat in beats]) for cycle, beats in frames]

    def cluster_frame(self, n):
        """The jet model's frame for crossing n: its BC, header in the arrival window."""
        plan = self.plan
        start = plan.start(n)
        found = [(cycle, beats) for cycle, beats in self.model_frames
                 if start + CALO_HEADER_WINDOW[0] <= cycle <= start + CALO_HEADER_WINDOW[1]
                 and header_fields(beats[0])["bc"] == plan.bc(n)]
        return found[-1] if found else (None, None)

    def expect_frames(self):
        """Output frame of every crossing from the jet model's frames and the planned tracks."""
        plan = self.plan
        for n in range(plan.crossings):
            cycle, beats = self.cluster_frame(n)
            jets = []
            whole = False
            upstream = False
            offset = None
            if beats is not None:
                header = header_fields(beats[0])
                fields = [jet_fields(beat) for beat in beats[1:]]
                flags = [field["valid"] for field in fields]
                whole = (len(beats) == JET_BEATS and flags == sorted(flags, reverse=True)
                         and sum(flags) == header["jet_count"])
                upstream = bool(header["empty"])
                offset = cycle - plan.start(n)
                jets = [Jet(bool(field["valid"]), field["eta"], field["phi"], field["et"]) for field in fields]
            bank = plan.bank_of(n)
            outcome = verdict([whole], [offset], [True] * NUM_TRACK, list(plan.track_offsets),
                              bank.calo_mask, bank.track_mask, [upstream])
            result = None
            if not outcome.empty:
                calo_read = read_flags(outcome.good[0], bank.calo_mask)
                track_read = read_flags(outcome.good[1], bank.track_mask)
                result = process_crossing(bank, NUM_CALO, NUM_TRACK, [jets], plan.track_links[n], calo_read,
                                          track_read)
            if [jet for jet in jets if jet.valid] != plan.planned[n]:
                self.moved.append(n)
            frame = expected_frame(plan.bc(n), n % plan.orbit == 0, plan.epoch(n), outcome.empty,
                                   outcome.calo_bad_mask, outcome.track_bad_mask, result)
            self.results[n] = (outcome, result)
            self.expected[n] = encode_output_frame(frame)

    def check_frames(self):
        """Every output beat against the chained models, and nothing outside the frames."""
        plan = self.plan
        recorder = self.env.recorder
        cycles = len(recorder.out_valid)
        expected_cycles = {}
        for n, beats in self.expected.items():
            for index, beat in enumerate(beats):
                expected_cycles[plan.header_cycle(n) + index] = (n, index, beat)
        wrong_frames = set()
        shown = 0
        for cycle in range(cycles):
            valid = recorder.out_valid[cycle]
            data = recorder.out_data[cycle]
            if cycle not in expected_cycles:
                if valid or data:
                    self.error(f"correlator: out_valid {valid} out_data {data:#018x} in cycle {cycle}, "
                               f"outside every frame")
                continue
            n, index, beat = expected_cycles[cycle]
            if valid and data == beat:
                continue
            if n not in wrong_frames:
                wrong_frames.add(n)
                seen = [recorder.out_data[plan.header_cycle(n) + k] if plan.header_cycle(n) + k < cycles else 0
                        for k in range(OUTPUT_BEATS)]
                shown += 1
                if shown <= SHOWN:
                    self.error(f"chain: crossing {n} (BC {plan.bc(n)}, s {plan.start(n)}), beat {index} in cycle "
                               f"{cycle}: out_valid {valid}\n    seen     {describe_frame(seen)}\n"
                               f"    expected {describe_frame(self.expected[n])}")
                    for k in range(OUTPUT_BEATS):
                        if seen[k] != self.expected[n][k]:
                            self.error(f"    beat {k}: seen {describe_beat(seen[k], k)}\n"
                                       f"            expected {describe_beat(self.expected[n][k], k)}")
        if max(expected_cycles) >= cycles:
            self.error(f"correlator: the run ended in cycle {cycles} before the last frame")
        self.notes.append(f"chained models: {len(self.expected)} frames, {len(wrong_frames)} differ from the "
                          f"correlator")

    def check_latency(self):
        """Arrival of the jet processor's frames and the latency from the latest last input beat."""
        plan = self.plan
        frames = dict(self.env.recorder.calo_frames())
        latencies = set()
        for n in range(plan.crossings):
            cycle = plan.calo_header(n)
            beats = frames.get(cycle)
            if beats is None or len(beats) != JET_BEATS or header_fields(beats[0])["bc"] != plan.bc(n):
                self.error(f"arrival: no seven-beat cluster frame of BC {plan.bc(n)} at the correlator in cycle "
                           f"{cycle} (s({n}) {plan.calo_offset:+d})")
                continue
            trailers = [plan.track_header(t, n) + TRACK_BEATS - 1 for t in range(NUM_TRACK)]
            last = max([cycle + JET_BEATS - 1] + trailers)
            latencies.add(plan.header_cycle(n) + OUTPUT_BEATS - 1 - last)
        if latencies != {plan.latency()}:
            self.error(f"correlator: latency {sorted(latencies)}, specified {plan.latency()}")
        self.notes.append(f"correlator latency {sorted(latencies)} cycles from the latest last input beat")

    def check_registers(self):
        """Identity, status and counters after the drain."""
        plan = self.plan
        results = [result for outcome, result in self.results.values() if result is not None]
        empty = sum(outcome.empty for outcome, _ in self.results.values())
        last = plan.crossings - 1
        expected = {name: 0 for name in READBACK}
        expected.update({
            "ID": BLOCK_ID,
            "VERSION": BLOCK_VERSION,
            "SIZE": NUM_CALO | NUM_TRACK << 8,
            "STATUS": plan.epoch(last) << 3,
            "CROSSING_COUNT": plan.crossings,
            "EMPTY_COUNT": empty,
            "NO_VERTEX_COUNT": sum(not result.vertex_valid for result in results),
            "OVERFLOW_COUNT": sum(result.overflow for result in results),
            "PILEUP_COUNT": sum(result.pileup_count for result in results),
        })
        reads = {}
        for access in self.env.recorder.accesses:
            if not access.write and access.setup_cycle >= plan.readback:
                reads[access.addr] = access
        for name in READBACK:
            access = reads.get(REGISTERS[name])
            if access is None or access.ready_cycle is None:
                self.error(f"correlator: {name} not read back")
                continue
            if access.pslverr or access.prdata != expected[name]:
                self.error(f"correlator: {name} read {access.prdata:#x} (PSLVERR {access.pslverr}), "
                           f"expected {expected[name]:#x}")

    def check_stimulus(self):
        """The run must exercise vertices, links, both kinds of candidate, weights and overflow."""
        results = [result for _, result in self.results.values() if result is not None]
        candidates = [candidate for result in results for candidate in result.candidates]
        charged = [candidate for candidate in candidates if not candidate.neutral]
        linked = sum(candidate.linked for candidate in charged)
        neutral = [candidate for candidate in candidates if candidate.neutral]
        weights = sorted({candidate.z0_weight for candidate in neutral})
        vertices = sum(result.vertex_valid for result in results)
        overflow = sum(result.overflow for result in results)
        short = sum(int((result.remainder[result.cluster_present] < 0).sum()) for result in results)
        pileup = sum(result.pileup_count for result in results)
        self.notes.append(f"{len(results)} frames with a vertex in {vertices}, {len(charged)} charged candidates "
                          f"({linked} linked), {len(neutral)} neutral with {len(weights)} weights, {overflow} "
                          f"overflows, {short} clusters over-explained by tracks, {pileup} pile-up tracks")
        needs = [("frames with a vertex", vertices, len(results) // 2),
                 ("frames without one", len(results) - vertices, 1),
                 ("linked charged candidates", linked, 40), ("unlinked charged candidates", len(charged) - linked, 5),
                 ("neutral candidates", len(neutral), 40), ("weights", len(weights), 4), ("overflows", overflow, 1),
                 ("over-explained clusters", short, 3), ("pile-up tracks", pileup, 50)]
        if self.moved:
            self.error(f"stimulus: the jets of crossings {self.moved[:SHOWN]} differ from the planned clustering, "
                       f"so their tracks need not point at the clusters")
        for what, count, least in needs:
            if count < least:
                self.error(f"stimulus: {count} {what}, at least {least} needed")

    @property
    def notes(self):
        return self.plan.notes


_RUN = {}


async def run_pf_system(dut, plan):
    """Run one system plan and fail on any difference from the chained models or the rules."""
    plan.describe()
    test = type(f"PfSystemTest_{plan.name}", (PfSystemTest,), {"plan": plan})
    _RUN.clear()
    await uvm_root().run_test(test)
    run = _RUN["test"]
    board = run.env.processor_board
    for note in board.notes:
        dut._log.info(f"jet processor: {note}")
    errors = [f"jet processor: {text}" for text in board.errors]
    for note in plan.notes:
        dut._log.info(note)
    errors += run.errors
    if errors:
        raise AssertionError(f"{plan.name}: {len(errors)} differences\n" + "\n".join(errors[:60]))
    return run
