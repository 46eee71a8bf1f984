# =============================================================================
# scoreboard.py : model comparison of decision beats and APB responses
# =============================================================================
import numpy as np
from pyuvm import uvm_component

from .stimulus import FRAME_BEATS, SCORE_BITS, signed

SHOWN = 8

# -----------------------------------------------------------------------------
# Decision beat fields
# -----------------------------------------------------------------------------
BEAT_FIELDS = (
    ("BC", 0, 12),
    ("EMPTY", 12, 1),
    ("DISABLED", 13, 1),
    ("ORBIT_START", 14, 1),
    ("EPOCH", 15, 1),
    ("BAD_MASK", 16, 8),
    ("INPUT_MASK", 24, 8),
    ("DECISION", 32, 4),
    ("SCORE", 36, 24),
    ("reserved", 60, 4),
)


def beat_fields(data):
    fields = {name: (data >> low) & ((1 << width) - 1) for name, low, width in BEAT_FIELDS}
    fields["SCORE"] = signed(fields["SCORE"], SCORE_BITS)
    return fields


def describe_beat(data):
    fields = beat_fields(data)
    return " ".join(f"{name} {fields[name]:#x}" if name.endswith("MASK") else f"{name} {fields[name]}"
                    for name, _, _ in BEAT_FIELDS)


def beat_difference(seen, expected):
    seen_fields = beat_fields(seen)
    expected_fields = beat_fields(expected)
    return ", ".join(f"{name} {seen_fields[name]} (expected {expected_fields[name]})"
                     for name, _, _ in BEAT_FIELDS if seen_fields[name] != expected_fields[name])


# -----------------------------------------------------------------------------
# Frames at the pins
# -----------------------------------------------------------------------------
def input_frames(recorder, p):
    """(header cycle, BC) of every seven-beat run of input p."""
    frames = []
    run_start = None
    valid = recorder.in_valid
    for cycle in range(recorder.cycles + 1):
        bit = (valid[cycle] >> p) & 1 if cycle < recorder.cycles else 0
        if bit and run_start is None:
            run_start = cycle
        elif not bit and run_start is not None:
            if cycle - run_start == FRAME_BEATS:
                header = (recorder.in_data[run_start] >> (64 * p)) & 0xFFF
                frames.append((run_start, header))
            run_start = None
    return frames


# -----------------------------------------------------------------------------
# Scoreboard
# -----------------------------------------------------------------------------
class Scoreboard(uvm_component):
    def connect_phase(self):
        self.errors = []
        self.notes = []
        self.result = None
        self.record = None
        self.beats = []
        self.model_beats = []

    def error(self, text):
        if len(self.errors) < 200:
            self.errors.append(text)

    def make_record(self, recorder):
        from pjt_bdt_model import ApbAccess, Record

        count = recorder.cycles
        inputs = recorder.num_inputs
        packed = np.array(recorder.in_valid, np.uint64)
        in_valid = ((packed[:, None] >> np.arange(inputs, dtype=np.uint64)) & np.uint64(1)).astype(np.uint8)
        in_data = np.zeros((count, inputs), np.uint64)
        mask = (1 << 64) - 1
        for cycle, word in enumerate(recorder.in_data):
            if word:
                in_data[cycle] = [(word >> (64 * p)) & mask for p in range(inputs)]
        accesses = [ApbAccess(setup_cycle=access.setup_cycle, write=access.write, addr=access.addr,
                              wdata=access.wdata, strb=access.strb) for access in recorder.accesses]
        return Record(num_inputs=inputs, in_valid=in_valid, in_data=in_data,
                      orbit_marker=np.array(recorder.orbit_marker, np.uint8),
                      rst_n=np.array(recorder.rst_n, np.uint8), apb=accesses)

    def check(self, recorder, scenario):
        from pjt_bdt_model import Classifier

        self.recorder = recorder
        self.scenario = scenario
        self.record = self.make_record(recorder)
        model = Classifier(num_inputs=scenario.num_inputs, num_engines=scenario.num_engines)
        self.model = model
        self.result = model.run(self.record)

        # Beats before the first reset come from an unknown state
        lows = np.flatnonzero(self.record.rst_n == 0)
        self.first_reset = int(lows[0]) if len(lows) else recorder.cycles
        self.beats = [(cycle, data) for cycle, data in recorder.beats() if cycle >= self.first_reset]
        self.model_beats = [(int(cycle), int(data)) for cycle, data in self.result.beats
                            if int(cycle) >= self.first_reset]
        self.compare_beats()
        self.compare_apb()
        self.check_pins()
        self.notes.append(f"{len(self.beats)} decision beats and {len(recorder.accesses)} APB accesses "
                          f"compared over {recorder.cycles} cycles")
        fields = [beat_fields(data) for _, data in self.beats]
        bits = [sum((beat["DECISION"] >> k) & 1 for beat in fields) for k in range(4)]
        self.notes.append(f"beats with EMPTY {sum(beat['EMPTY'] for beat in fields)}, DISABLED "
                          f"{sum(beat['DISABLED'] for beat in fields)}, decision bits 0 to 3 set {bits}")

    def compare_beats(self):
        seen, expected = self.beats, self.model_beats
        if len(seen) != len(expected):
            seen_cycles = {cycle for cycle, _ in seen}
            expected_cycles = {cycle for cycle, _ in expected}
            self.error(f"{len(seen)} decision beats, model has {len(expected)}; only seen in cycles "
                       f"{sorted(seen_cycles - expected_cycles)[:SHOWN]}, only expected in cycles "
                       f"{sorted(expected_cycles - seen_cycles)[:SHOWN]}")
        wrong = 0
        for index, ((cycle, data), (model_cycle, model_data)) in enumerate(zip(seen, expected)):
            if cycle == model_cycle and data == model_data:
                continue
            wrong += 1
            if wrong > SHOWN:
                continue
            text = f"beat {index} in cycle {cycle}"
            if cycle != model_cycle:
                text += f" (expected in cycle {model_cycle})"
            if data != model_data:
                text += f": {beat_difference(data, model_data)}"
            self.error(f"{text}\n    seen     {describe_beat(data)}\n    expected {describe_beat(model_data)}")
        if wrong > SHOWN:
            self.error(f"{wrong} of {min(len(seen), len(expected))} decision beats differ from the model")

    def compare_apb(self):
        accesses = self.recorder.accesses
        responses = list(self.result.apb)
        if len(responses) != len(accesses):
            self.error(f"{len(accesses)} APB accesses, model answered {len(responses)}")
        wrong = 0
        unknown = 0
        for access, (ready_cycle, prdata, pslverr) in zip(accesses, responses):
            problems = []
            if access.ready_cycle != ready_cycle:
                seen = "never completed" if access.ready_cycle is None else f"ready in cycle {access.ready_cycle}"
                expected = "no completion" if ready_cycle is None else f"cycle {ready_cycle}"
                problems.append(f"{seen}, expected {expected}")
            elif ready_cycle is not None:
                if access.pslverr != int(pslverr):
                    problems.append(f"PSLVERR {access.pslverr}, expected {int(pslverr)}")
                if not access.write and prdata is None:
                    # A tree word never written since the start reads as whatever the flops hold
                    unknown += 1
                elif not access.write and access.prdata_unknown:
                    problems.append(f"read X or Z, expected {int(prdata):#010x}")
                elif not access.write and access.prdata != int(prdata):
                    problems.append(f"read {access.prdata:#010x}, expected {int(prdata):#010x}")
            if problems:
                wrong += 1
                if wrong <= SHOWN:
                    self.error(f"APB {access}: " + ", ".join(problems))
        if wrong > SHOWN:
            self.error(f"{wrong} of {len(accesses)} APB accesses differ from the model")
        if unknown:
            self.notes.append(f"{unknown} reads of unwritten tree words not compared")

    def check_pins(self):
        """Rules that hold at the pins whatever the stimulus."""
        recorder = self.recorder
        for text in recorder.unknown:
            self.error(text)
        shown = 0
        for cycle in range(self.first_reset, recorder.cycles):
            problems = []
            if not recorder.out_valid[cycle] and recorder.out_data[cycle]:
                problems.append(f"out_data {recorder.out_data[cycle]:#x} with out_valid low")
            if recorder.out_valid[cycle] and recorder.out_data[cycle] >> 60:
                problems.append("reserved beat bits set")
            if not recorder.rst_n[cycle] and (recorder.out_valid[cycle] or recorder.pready[cycle]):
                problems.append("out_valid or apb_pready high while rst_n is low")
            if problems and shown < SHOWN:
                shown += 1
                self.error(f"cycle {cycle}: " + ", ".join(problems))
