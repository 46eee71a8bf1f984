# =============================================================================
# scoreboard.py : frame comparison, latency and APB read-back
# =============================================================================
from pyuvm import uvm_component

from .stimulus import LAST_BEAT, OUT_BEATS, header_offset

SHOWN = 8

# -----------------------------------------------------------------------------
# Output beat fields
# -----------------------------------------------------------------------------
HEADER_FIELDS = (
    ("BC",             0,  12),
    ("EMPTY",          12, 1),
    ("ORBIT_START",    13, 1),
    ("EPOCH",          14, 1),
    ("VERTEX_VALID",   15, 1),
    ("CALO_BAD_MASK",  16, 4),
    ("TRACK_BAD_MASK", 20, 4),
    ("VERTEX_BIN",     24, 5),
    ("CHARGED_COUNT",  29, 6),
    ("NEUTRAL_COUNT",  35, 5),
    ("HT",             40, 20),
    ("reserved",       60, 4),
)

CANDIDATE_FIELDS = (
    ("VALID",     0,  1),
    ("NEUTRAL",   1,  1),
    ("LINKED",    2,  1),
    ("PT",        3,  14),
    ("ETA",       17, 10),
    ("PHI",       27, 8),
    ("Z0_WEIGHT", 35, 10),
    ("CHARGE",    45, 1),
    ("CLUSTER",   46, 5),
    ("INDEX",     51, 7),
    ("reserved",  58, 6),
)


def fields(data, table):
    return {name: (data >> low) & ((1 << width) - 1) for name, low, width in table}


def header_fields(data):
    return fields(data, HEADER_FIELDS)


def candidate_fields(data):
    return fields(data, CANDIDATE_FIELDS)


def describe(data, table):
    return " ".join(f"{name} {value:#x}" if name.endswith("MASK") else f"{name} {value}"
                    for name, value in fields(data, table).items())


def difference(seen, expected, table):
    seen_fields = fields(seen, table)
    expected_fields = fields(expected, table)
    return ", ".join(f"{name} {seen_fields[name]} (expected {expected_fields[name]})"
                     for name, _, _ in table if seen_fields[name] != expected_fields[name])


# -----------------------------------------------------------------------------
# Scoreboard
# -----------------------------------------------------------------------------
class Scoreboard(uvm_component):
    """Compares every output frame with the prediction of its crossing as it arrives."""

    def connect_phase(self):
        self.scenario = self.cdb_get("scenario")
        self.errors = []
        self.notes = []
        self.compared = 0
        self.wrong_frames = 0
        self.latencies = {}
        self.matched = {}
        self.next = 0
        self.unexpected = []

    def error(self, text):
        if len(self.errors) < 200:
            self.errors.append(text)

    def receive(self, frame):
        """Take one whole frame from the monitor, matched to the next crossing by BC."""
        predictions = self.scenario.predictions
        bc = frame.beats[0] & 0xFFF
        index = self.next
        while index < len(predictions) and index < self.next + 4 and predictions[index].bc != bc:
            index += 1
        if index >= len(predictions) or predictions[index].bc != bc:
            self.unexpected.append(frame)
            self.error(f"frame in cycle {frame.header_cycle} with BC {bc} matches no crossing after "
                       f"{self.next - 1}: {describe(frame.beats[0], HEADER_FIELDS)}")
            return
        for skipped in predictions[self.next:index]:
            self.error(f"crossing {skipped.b} (BC {skipped.bc}) has no frame; the next frame, in cycle "
                       f"{frame.header_cycle}, is of crossing {predictions[index].b}")
        self.next = index + 1
        prediction = predictions[index]
        self.matched[prediction.b] = frame
        self.compare(frame, prediction)

    def compare(self, frame, prediction):
        self.compared += 1
        problems = []
        if frame.header_cycle != prediction.header_cycle:
            problems.append(f"header in cycle {frame.header_cycle}, expected in cycle {prediction.header_cycle} "
                            f"(s + {header_offset(self.scenario.num_calo)})")
        for n, (seen, expected) in enumerate(zip(frame.beats, prediction.beats)):
            if seen == expected:
                continue
            table = HEADER_FIELDS if n == 0 else CANDIDATE_FIELDS
            problems.append(f"beat {n}: {difference(seen, expected, table)}\n"
                            f"      seen     {describe(seen, table)}\n"
                            f"      expected {describe(expected, table)}")
        if problems:
            self.wrong_frames += 1
            if self.wrong_frames <= SHOWN:
                self.error(f"crossing {prediction.b} (BC {prediction.bc}, s = {prediction.start}): "
                           + "\n    ".join(problems))

        # Latency from the last beat of the latest unmasked input
        if not prediction.empty and prediction.input_last is not None:
            self.latencies[prediction.b] = frame.header_cycle + OUT_BEATS - 1 - prediction.input_last

    def finish(self, monitor):
        predictions = self.scenario.predictions
        for text in monitor.problems:
            self.error(text)
        missing = [prediction.b for prediction in predictions[self.next:]]
        if missing:
            self.error(f"{len(missing)} crossings without a frame at the end, first {missing[:SHOWN]}")
        if self.wrong_frames > SHOWN:
            self.error(f"{self.wrong_frames} of {self.compared} frames differ from the model")
        empty = sum(prediction.empty for prediction in predictions)
        self.notes.append(f"{self.compared} frames compared beat by beat, {empty} of {len(predictions)} "
                          f"expected EMPTY, {len(monitor.accesses)} APB accesses")

    # -------------------------------------------------------------------------
    # Latency
    # -------------------------------------------------------------------------
    def check_latency(self, expected, crossings=None, minimum=1):
        """Latency of every clean crossing equal to the figure and constant."""
        run = self.scenario
        measured = {b: value for b, value in self.latencies.items() if crossings is None or b in crossings}
        values = sorted(set(measured.values()))
        self.notes.append(f"latency measured on {len(measured)} crossings: {values} cycles, specified {expected}")
        errors = []
        if len(measured) < minimum:
            errors.append(f"latency measured on {len(measured)} crossings, fewer than {minimum}")
        if values and values != [expected]:
            wrong = [(b, value, run.predictions[b].input_last - run.start(b) - LAST_BEAT)
                     for b, value in sorted(measured.items()) if value != expected][:SHOWN]
            errors.append(f"latency {values}, expected {expected} on every crossing; first off (crossing, "
                          f"latency, last input beat - (s + 10)): {wrong}")
        return errors

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def check_accesses(self, monitor, driver):
        for text in driver.late:
            self.error(f"stimulus: {text}")
        if len(monitor.accesses) != len(driver.issued):
            self.error(f"{len(driver.issued)} accesses issued, {len(monitor.accesses)} seen at the pins")
        for op, access in zip(driver.issued, monitor.accesses):
            op.access = access
        for op in driver.issued:
            access = op.access
            if access is None or access.ready_cycle is None:
                self.error(f"{op}: did not complete")
            elif not access.write and access.prdata_unknown:
                self.error(f"{op}: read X or Z")
