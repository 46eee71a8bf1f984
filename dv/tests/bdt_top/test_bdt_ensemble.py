# =============================================================================
# test_bdt_ensemble.py : trained ensemble on held-apart jet events
# =============================================================================
import sys
from pathlib import Path

import cocotb

from common import beat_of, check_latency, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (ALIGN_DELAY, LEAF_WORD, LEAVES, NODES, RINGS, STATUS, TREE_COUNT, Jet,
                                 Tree, read, tree_address, write)

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "cases" / "bdt_ensemble"))

from events import INPUTS, decision_bits, ensemble_scores, events, features, load_ensemble, pass_counts  # noqa: E402
from pjt_bdt_model import unpack_jets  # noqa: E402

TABLE_IDLE = 1 << 3
ORBIT = 140
READ_BACK_CROSSINGS = 14
LEAF_WORDS = list(range(LEAF_WORD, LEAF_WORD + LEAVES))


def event_jets(words):
    """Jets of every input of one event, in the order the generator placed them."""
    fields = unpack_jets(words)
    jets = []
    for p in range(words.shape[0]):
        jets.append([Jet(int(fields["eta"][p, slot]), int(fields["phi"][p, slot]), int(fields["et"][p, slot]),
                         int(fields["veto"][p, slot]), int(fields["score"][p, slot]))
                     for slot in range(words.shape[1]) if fields["valid"][p, slot]])
    return jets


def table_word(tree, word):
    if word < NODES:
        return tree["feature"][word] << 16 | tree["threshold"][word]
    return tree["leaf"][word - LEAF_WORD] & 0xFFFF


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_table(status, read_backs):
    """TABLE_IDLE before the table is written, and the read-back against the file."""

    def check(board):
        errors = []
        for op, expected in [(status, None)] + read_backs:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
            elif access.pslverr:
                errors.append(f"{op}: PSLVERR")
            elif expected is None and not access.prdata & TABLE_IDLE:
                errors.append(f"{op}: STATUS {access.prdata:#x} without TABLE_IDLE before the table writes")
            elif expected is not None and access.prdata != expected:
                errors.append(f"{op}: read {access.prdata:#010x}, expected {expected:#010x}")
        return errors

    return check


def check_decisions(ensemble, scores, bits, labels):
    """Every beat against the offline ensemble, then the working points over the whole held-apart set."""

    def check(board):
        run = board.scenario
        errors = []
        seen_bits = []
        for b in range(run.crossings):
            found = beat_of(board, b)
            if found is None:
                errors.append(f"crossing {b}: no decision beat")
                continue
            cycle, fields = found
            seen_bits.append(fields["DECISION"])
            expected = {"EMPTY": 0, "DISABLED": 0, "BAD_MASK": 0, "SCORE": int(scores[b]),
                        "DECISION": int(bits[b])}
            wrong = [f"{name} {fields[name]} (offline {value})" for name, value in expected.items()
                     if fields[name] != value]
            if wrong:
                errors.append(f"crossing {b} beat in cycle {cycle}: " + ", ".join(wrong))
        if errors:
            return errors[:8] + [f"{len(errors)} of {run.crossings} crossings differ from the offline ensemble"]
        board.notes.append(f"{run.crossings} beats equal to the offline ensemble")
        held = ensemble["held_apart"]
        if run.crossings != held["events"]:
            return errors

        # The rates must be identical, because the block sees the features scored offline
        signal, background = pass_counts(seen_bits, labels)
        for k in range(4):
            board.notes.append(f"decision bit {k}: signal efficiency {signal[k]}/{held['signal']}, "
                               f"background rate {background[k]}/{held['background']}")
        if (signal, background) != (held["signal_pass"], held["background_pass"]):
            errors.append(f"passing signal {signal} and background {background}, ensemble file has "
                          f"{held['signal_pass']} and {held['background_pass']}")
        return errors

    return check


# -----------------------------------------------------------------------------
# Run set-up
# -----------------------------------------------------------------------------
def held_apart_run(dut, name, seed, crossings=None):
    """The ensemble programmed and the held-apart events on the inputs, one per crossing."""
    ensemble = load_ensemble()
    held = ensemble["held_apart"]
    crossings = held["events"] if crossings is None else crossings
    run = scenario(dut, name, seed=seed, crossings=crossings, skew=20, arrival=30, orbit=ORBIT)
    if run.num_inputs < INPUTS or run.max_trees < ensemble["tree_count"]:
        raise RuntimeError(f"the ensemble needs {INPUTS} inputs and {ensemble['tree_count']} trees, the block has "
                           f"{run.num_inputs} inputs and {run.max_trees} trees")

    # Offline scores of the held-apart events
    words, labels, _ = events(held["seed"], held["events"])
    vectors = features(words, ensemble["ht_threshold"], ensemble["mass_shift"])
    scores = ensemble_scores(ensemble, vectors)
    bits = decision_bits(scores, ensemble["thresholds"])
    if pass_counts(bits, labels) != (held["signal_pass"], held["background_pass"]):
        raise RuntimeError("the held-apart events no longer reproduce the counts of the ensemble file")

    # Inputs past the fourth send empty frames
    for b in range(run.crossings):
        jets = event_jets(words[b])
        for p in range(run.num_inputs):
            run.frame(p, b).jets = jets[p] if p < INPUTS else []

    config = run.config
    config["eta_offset"] = list(ensemble["eta_offset"]) + [RINGS * p for p in range(INPUTS, run.num_inputs)]
    config["ht_threshold"] = ensemble["ht_threshold"]
    config["mass_shift"] = ensemble["mass_shift"]
    config["bias"] = ensemble["bias"]
    config["thresholds"] = list(ensemble["thresholds"])
    config["enable"] = 1
    run.trees = [Tree(list(zip(tree["feature"], tree["threshold"])), tree["leaf"]) for tree in ensemble["trees"]]
    run.tree_count = ensemble["tree_count"]
    run.checks.append(check_decisions(ensemble, scores[:crossings], bits[:crossings], labels[:crossings]))
    return run, ensemble


def program(run, read_backs=()):
    """Table written while idle, optional read-back, then the shadows and the enable."""
    status = read(STATUS, label="table idle")
    setup = [status, write(ALIGN_DELAY, run.delay, label="align delay")]
    setup += run.table_writes()
    setup.append(write(TREE_COUNT, run.tree_count, label="tree count"))
    setup += [op for op, _ in read_backs]
    setup += run.config_writes()
    run.finalize(setup=setup)
    run.checks.append(check_table(status, list(read_backs)))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_trained_ensemble(dut):
    run, _ = held_apart_run(dut, "trained_ensemble", 801)
    program(run)
    run.checks.append(check_latency(minimum=run.crossings - 2))
    await run_scenario(dut, run)


@cocotb.test()
async def test_table_read_back(dut):
    run, ensemble = held_apart_run(dut, "table_read_back", 802, crossings=READ_BACK_CROSSINGS)
    read_backs = [(read(tree_address(tree, word), label=f"tree {tree}"), table_word(ensemble["trees"][tree], word))
                  for tree in range(ensemble["tree_count"]) for word in list(range(NODES)) + LEAF_WORDS]
    program(run, read_backs)
    await run_scenario(dut, run)
