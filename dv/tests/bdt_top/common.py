# =============================================================================
# common.py : helpers shared by the classifier top-level tests
# =============================================================================
from pjt_apb_pins import start_requester
from pjt_bdt_tb import Scenario, beat_fields, input_frames, sizes
from pjt_bdt_tb.agents import Timebase
from pjt_bdt_tb.stimulus import CROSSING, RESET_CYCLES, RESET_START, estimate_features

# Cycles searched after a crossing start for its decision beat
BEAT_SEARCH = 120


def scenario(dut, name, **options):
    inputs, engines = sizes(dut)
    return Scenario(inputs, engines, name, **options)


def beat_of(board, b):
    """The seen decision beat of upstream crossing b, found by BC after its start."""
    run = board.scenario
    start = run.start(b)
    bc = run.bc(b)
    for cycle, data in board.beats:
        if start <= cycle < start + BEAT_SEARCH and (data & 0xFFF) == bc:
            return cycle, beat_fields(data)
    return None


def intact(run, b):
    """Crossing b has a whole, unshifted frame on every unmasked input."""
    for p in range(run.num_inputs):
        if (run.config["mask"] >> p) & 1:
            continue
        frame = run.frame(p, b)
        if (frame is None or frame.length != 7 or frame.shift or frame.empty or frame.holes
                or frame.jet_count is not None or frame.bc != run.bc(b)):
            return False
    return True


# -----------------------------------------------------------------------------
# Checks run after the model comparison
# -----------------------------------------------------------------------------
def check_latency(crossings=None, minimum=1):
    """Last jet beat of the latest unmasked input to the decision beat, equal to the specified figure."""

    def check(board):
        run = board.scenario
        expected = run.latency()
        unmasked = [p for p in range(run.num_inputs) if not (run.config["mask"] >> p) & 1]
        frames = {p: input_frames(board.recorder, p) for p in unmasked}
        measured = {}
        errors = []
        for b in crossings if crossings is not None else range(run.crossings):
            if not intact(run, b):
                continue
            found = beat_of(board, b)
            if found is None:
                errors.append(f"crossing {b} (BC {run.bc(b)}): no decision beat after cycle {run.start(b)}")
                continue
            cycle, fields = found
            last_beats = []
            for p in unmasked:
                headers = [header for header, bc in frames[p] if bc == run.bc(b) and header < cycle]
                if headers:
                    last_beats.append(headers[-1] + 6)
            if len(last_beats) == len(unmasked):
                measured[b] = cycle - max(last_beats)
        values = sorted(set(measured.values()))
        board.notes.append(f"latency measured on {len(measured)} crossings: {values} cycles, "
                           f"specified {expected}")
        if len(measured) < minimum:
            errors.append(f"latency measured on {len(measured)} crossings, fewer than {minimum}")
        if values and values != [expected]:
            wrong = [(b, value) for b, value in measured.items() if value != expected][:8]
            errors.append(f"latency {values}, specified {expected} and constant; first off (crossing, "
                          f"latency): {wrong}")
        return errors

    return check


def expect_beats(table):
    """Fields of the decision beats of listed crossings, as {b: {field: value}}."""

    def check(board):
        errors = []
        for b, fields in sorted(table.items()):
            found = beat_of(board, b)
            if found is None:
                errors.append(f"crossing {b}: no decision beat")
                continue
            seen = found[1]
            for name, value in fields.items():
                if seen[name] != value:
                    errors.append(f"crossing {b} beat in cycle {found[0]}: {name} {seen[name]}, "
                                  f"expected {value}")
        return errors

    return check


def steady_beats(first, last):
    """One beat every 14 cycles for crossings first to last - 1, none missing."""

    def check(board):
        errors = []
        found = [beat_of(board, b) for b in range(first, last)]
        missing = [first + index for index, beat in enumerate(found) if beat is None]
        if missing:
            errors.append(f"{len(missing)} crossings without a decision beat, first {missing[:8]}")
        cycles = [beat[0] for beat in found if beat is not None]
        gaps = sorted({later - earlier for earlier, later in zip(cycles, cycles[1:])})
        if gaps and gaps != [CROSSING]:
            errors.append(f"beat spacing {gaps} cycles, expected {CROSSING}")
        board.notes.append(f"{len(cycles)} beats for {last - first} crossings, spacing {gaps}")
        return errors

    return check



def expect_bad(run, bad):
    """BAD_MASK and EMPTY of every planned crossing, from {b: bad-input mask}; others clean."""
    table = {}
    for b in range(run.crossings):
        mask = bad.get(b, 0)
        empty = int(bool(mask & ~run.config["mask"]))
        fields = {"BAD_MASK": mask, "EMPTY": empty, "INPUT_MASK": run.config["mask"]}
        if empty:
            fields.update({"SCORE": 0, "DECISION": 0})
        table[b] = fields
    return expect_beats(table)


def check_scores(crossings=None):
    """Score and decision bits from the features of the jets sent, for probe ensembles."""

    def check(board):
        run = board.scenario
        config = run.config
        count = run.tree_count
        errors = []
        checked = 0
        for b in crossings if crossings is not None else range(run.crossings):
            if not intact(run, b):
                continue
            found = beat_of(board, b)
            if found is None:
                continue
            features = estimate_features([run.frame(p, b) for p in range(run.num_inputs)], config)
            score = config["bias"] + sum(tree.leaf(features) for tree in run.trees[:count])
            decision = sum(1 << k for k, value in enumerate(config["thresholds"]) if score >= value)
            seen = found[1]
            checked += 1
            if (seen["SCORE"], seen["DECISION"]) != (score, decision):
                errors.append(f"crossing {b}: SCORE {seen['SCORE']} DECISION {seen['DECISION']:#x}, "
                              f"from the features {score} {decision:#x}; features {features}")
        board.notes.append(f"score from the features checked on {checked} crossings")
        return errors[:8]

    return check


# -----------------------------------------------------------------------------
# Register responses and read values
# -----------------------------------------------------------------------------
def expect_responses(table):
    """(op, PSLVERR, read data or None) of planned accesses."""

    def check(board):
        errors = []
        for op, slverr, data in table:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
                continue
            if access.pslverr != slverr:
                errors.append(f"{op}: PSLVERR {access.pslverr}, expected {slverr}")
            if data is not None and access.prdata != data:
                errors.append(f"{op}: read {access.prdata:#010x}, expected {data:#010x}")
        return errors

    return check


def first_access_cycle(op):
    return None if op.access is None else op.access.setup_cycle + 1


def final_value(board, addr):
    """Read-back of a register after the run, or None if it did not complete."""
    for op in board.scenario.final:
        if op.addr == addr and op.access is not None and op.access.ready_cycle is not None:
            return op.access.prdata
    return None


def expect_final(table):
    """Read-back values of the run, as {address: value}."""

    def check(board):
        errors = []
        for addr, value in sorted(table.items()):
            seen = final_value(board, addr)
            if seen != value:
                shown = "no read" if seen is None else f"{seen:#x}"
                errors.append(f"read-back of {addr:#06x}: {shown}, expected {value:#x}")
        return errors

    return check


# -----------------------------------------------------------------------------
# Beats under a configuration that changes at the markers
# -----------------------------------------------------------------------------
def whole(run, b, mask):
    """Crossing b has a whole, unshifted frame on every input outside the mask."""
    for p in range(run.num_inputs):
        if (mask >> p) & 1:
            continue
        frame = run.frame(p, b)
        if (frame is None or frame.length != 7 or frame.shift or frame.empty or frame.holes
                or frame.jet_count is not None or frame.bc != run.bc(b)):
            return False
    return True


def expected_score(run, b, config):
    features = estimate_features([run.frame(p, b) for p in range(run.num_inputs)], config)
    score = config["bias"] + sum(tree.leaf(features) for tree in run.trees[:run.tree_count])
    decision = sum(1 << k for k, value in enumerate(config["thresholds"]) if score >= value)
    return score, decision, features


def check_banks(bank_of, crossings, epoch_of=None):
    """INPUT_MASK, DISABLED, EPOCH, SCORE and DECISION of clean crossings from the bank each should use.

    bank_of(b) gives the configuration of crossing b in the form of Scenario.config.
    """

    def check(board):
        run = board.scenario
        errors = []
        checked = 0
        for b in crossings:
            config = bank_of(b)
            if not whole(run, b, config["mask"]):
                continue
            found = beat_of(board, b)
            if found is None:
                errors.append(f"crossing {b}: no decision beat")
                continue
            cycle, seen = found
            expected = {"INPUT_MASK": config["mask"], "DISABLED": int(not config["enable"]), "EMPTY": 0}
            if whole(run, b, 0):
                expected["BAD_MASK"] = 0
            if epoch_of is not None:
                expected["EPOCH"] = epoch_of(b)
            if config["enable"]:
                score, decision, _ = expected_score(run, b, config)
                expected.update({"SCORE": score, "DECISION": decision})
            else:
                expected.update({"SCORE": 0, "DECISION": 0})
            wrong = [f"{name} {seen[name]} (expected {value})" for name, value in expected.items()
                     if seen[name] != value]
            checked += 1
            if wrong:
                errors.append(f"crossing {b} beat in cycle {cycle}: " + ", ".join(wrong))
        board.notes.append(f"bank of {checked} crossings checked from the features")
        return errors[:12]

    return check


def no_beats_between(first, last):
    """No decision beat in cycles first to last - 1."""

    def check(board):
        seen = [cycle for cycle, _ in board.beats if first <= cycle < last]
        return [f"decision beats in cycles {seen[:8]}, none expected from {first} to {last - 1}"] if seen else []

    return check


# -----------------------------------------------------------------------------
# Pin-level APB requester
# -----------------------------------------------------------------------------
def start_pins(dut):
    """Clock and reset of the top with idle inputs, for a test that drives the bus itself."""
    dut.rst_n.value = 0
    timebase = Timebase(dut)
    bus = start_requester(dut, timebase, ("in_valid", "in_data", "orbit_marker"),
                          lambda cycle: RESET_START <= cycle < RESET_START + RESET_CYCLES)
    timebase.start()
    return timebase, bus
