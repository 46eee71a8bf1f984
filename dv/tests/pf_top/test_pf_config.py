# =============================================================================
# test_pf_config.py : shadow applies, refused writes and meeting requests
# =============================================================================
import cocotb

from common import check_final, expect_empty, expect_headers, expect_responses, scenario
from pjt_pf_tb import CALO, TRACK, run_scenario
from pjt_pf_tb.stimulus import (CALO_FRAMING_COUNT, CRC_STICKY, CROSSING_COUNT, DR2_LINK, DR2_MIN,
                                DR2_PUPPI, ETA_OFFSET, ETA_OFFSET_MAX, FRAMING_STICKY, JETS, NEUTRAL_MIN,
                                ORBIT_ERROR_COUNT, SHADOW_FIELDS, TRACK_CRC_COUNT, TRACK_STICKY_SHIFT,
                                UPSTREAM_STICKY, VERTEX_MIN, WEIGHT, WEIGHT_ONE, WEIGHTS, header_offset,
                                random_config, read, write)
from test_pf_review import neutral_config

SHADOW_NAMES = ["calo_mask", "track_mask", "eta_offset", "weight"] + [name for name, *_ in SHADOW_FIELDS]


def different_config(run, previous, calo_mask, track_mask):
    """Random cuts and weights in which every shadowed value differs from the previous set."""
    config = random_config(run.rng, run.num_calo, run.num_track)
    config["calo_mask"] = calo_mask
    config["track_mask"] = track_mask
    for name, _, _, _, lowest, highest in SHADOW_FIELDS:
        if config[name] == previous[name]:
            config[name] = config[name] + 1 if config[name] < highest else lowest
    config["eta_offset"] = [(value + 7) % (ETA_OFFSET_MAX + 1) if p < run.num_calo else 0
                            for p, value in enumerate(previous["eta_offset"])]
    config["weight"] = [(value + 5) % (WEIGHT_ONE + 1) for value in previous["weight"]]

    # Clusters without a vertex track take WEIGHT[0], and with one input of each kind masked in turn they
    # carry every candidate of the crossing
    config["weight"][0] = 200 if previous["weight"][0] != 200 else 230
    return config


def check_completions(table):
    """Stimulus check: accesses complete in the planned cycles, as (op, cycle)."""

    def check(board):
        errors = []
        for op, cycle in table:
            access = op.access
            if access is None or access.ready_cycle != cycle:
                seen = None if access is None else access.ready_cycle
                errors.append(f"{op}: completed in cycle {seen}, planned for cycle {cycle}")
        return errors

    return check


# -----------------------------------------------------------------------------
# Applies
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_apply_every_parameter(dut):
    """Every shadowed register and the weight table rewritten before a marker, then again over a held marker."""
    run = scenario(dut, "apply_every_parameter", seed=1001, crossings=80, orbit=24, delay=40, clusters=JETS)
    run.finalize()
    first = different_config(run, run.config, 0, 1)
    ops = run.change_config(run.start(2), first)
    assert run.start(2) + 3 * len(ops) < run.marker_cycle(24)
    second = different_config(run, first, 1, 0)
    ops = run.change_config(run.start(26), second)
    run.hold(48)
    assert run.start(26) + 3 * len(ops) < run.start(48) - 40

    def banks(board):
        """Stimulus check: every shadow changes at 24 or 72, and nothing changes at the held 48."""
        plan = board.scenario
        errors = []
        for b, wanted in ((23, run.config), (24, first), (47, first), (48, first), (71, first), (72, second)):
            bank = plan.bank_config(b)
            errors += [f"plan: crossing {b} {name} not as intended" for name in SHADOW_NAMES
                       if bank[name] != wanted[name]]
        for name in SHADOW_NAMES:
            if first[name] == run.config[name] and second[name] == first[name]:
                errors.append(f"plan: {name} does not change")
        for side in ((22, 23), (24, 25), (46, 47), (48, 49), (70, 71), (72, 73)):
            if not any(plan.predictions[b].result.candidates for b in side):
                errors.append(f"plan: crossings {side} beside an apply have no candidate")
        return errors

    run.checks.append(banks)
    run.checks.append(expect_headers({23: {"EPOCH": 1}, 24: {"EPOCH": 0}, 48: {"EPOCH": 0}, 72: {"EPOCH": 1}}))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_weight_table_mid_orbit(dut):
    """The whole weight table rewritten in the middle of an orbit of neutral candidates reaches no crossing early."""
    run = scenario(dut, "weight_table_mid_orbit", seed=1002, crossings=64, orbit=32, neutral=True, delay=20,
                   primary_share=0.9)
    neutral_config(run)

    # Codes of sums from about 2^17 to 2^25 spread over the table
    run.config["alpha_offset"] = 150
    run.finalize()
    table = [(value + 97) % (WEIGHT_ONE + 1) for value in run.config["weight"]]
    ops = run.change_config(run.start(8), {"weight": table})
    assert len(ops) == WEIGHTS and run.start(8) + 3 * WEIGHTS < run.start(32)

    def used(board):
        """Stimulus check: the frames on both sides use many different weights."""
        weights = {int(w) for prediction in board.scenario.predictions if not prediction.empty
                   for w, present in zip(prediction.result.weight, prediction.result.cluster_present) if present}
        board.notes.append(f"{len(weights)} different weights on neutral candidates")
        return [] if len(weights) >= 6 else [f"plan: only weights {sorted(weights)} used"]

    run.checks.append(used)
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_write_at_apply_edge(dut):
    """WEIGHT[0] and CALO_SCALE writes completing in s(0) wait an orbit, and in s(0) - 1 are applied."""
    run = scenario(dut, "write_at_apply_edge", seed=1003, crossings=84, orbit=16, neutral=True, delay=10)
    neutral_config(run)

    # Every cluster takes WEIGHT[0] with ALPHA_OFFSET 511
    run.config["alpha_offset"] = 511
    run.config["calo_scale"] = 150
    run.finalize()
    initial = run.config["weight"][0]
    start = run.start
    edges = []
    for b, delta, update in ((16, 0, {"weight": [100] + run.config["weight"][1:]}),
                             (32, -1, {"calo_scale": 200}),
                             (48, -1, {"weight": [200] + run.config["weight"][1:]}),
                             (64, 0, {"calo_scale": 90})):
        ops = run.change_config(start(b) + delta - 2, update)
        assert len(ops) == 1
        edges.append((ops[0], start(b) + delta))

    def banks(board):
        plan = board.scenario
        wanted = {16: (initial, 150), 31: (initial, 150), 32: (100, 200), 47: (100, 200), 48: (200, 200),
                  64: (200, 200), 80: (200, 90)}
        errors = []
        for b, (weight, scale) in wanted.items():
            bank = plan.bank_config(b)
            if (bank["weight"][0], bank["calo_scale"]) != (weight, scale):
                errors.append(f"plan: crossing {b} WEIGHT[0] {bank['weight'][0]} CALO_SCALE {bank['calo_scale']}")
        return errors

    run.checks.append(banks)
    run.checks.append(check_completions(edges))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Refused writes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_refused_writes_mid_traffic(dut):
    """Every out-of-range value of the map, written between markers, answers PSLVERR and changes no frame."""
    run = scenario(dut, "refused_writes_mid_traffic", seed=1004, crossings=64, orbit=32, delay=30)
    run.finalize()
    config = run.config
    table = []

    def refused(addr, data, strb, kept, label):
        table.append((write(addr, data, strb=strb, label=label), 1, None))
        table.append((read(addr, label=label), 0, kept))

    for p in range(run.num_calo):
        for value in (115, 127):
            refused(ETA_OFFSET + 4 * p, value, 0xF, config["eta_offset"][p], f"eta offset {p} {value}")
    for i in (0, 17, WEIGHTS - 1):
        for value in (257, 511):
            refused(WEIGHT + 4 * i, value, 0xF, config["weight"][i], f"weight {i} {value}")
    for addr, name in ((DR2_LINK, "dr2_link"), (DR2_PUPPI, "dr2_puppi"), (DR2_MIN, "dr2_min")):
        for value in (256, 1023):
            refused(addr, value, 0xF, config[name], f"{name} {value}")
    for addr, name in ((DR2_MIN, "dr2_min"), (VERTEX_MIN, "vertex_min"), (NEUTRAL_MIN, "neutral_min")):
        refused(addr, 0, 0xF, config[name], f"{name} 0")
        junk = {"dr2_min": 0xFFFFFC00, "vertex_min": 0xFFC00000, "neutral_min": 0xFFFFC000}[name]
        refused(addr, junk, 0xF, config[name], f"{name} 0 under junk")

    # In range as written, out of range once merged with the lanes kept
    full = [i for i in range(WEIGHTS) if config["weight"][i] >> 8][:2]
    partial = [i for i in range(WEIGHTS) if config["weight"][i] & 0xFF][:2]
    for i in full:
        refused(WEIGHT + 4 * i, 0x01, 0x1, config["weight"][i], f"weight {i} low lane over 256")
    for i in partial:
        refused(WEIGHT + 4 * i, 0x100, 0x2, config["weight"][i], f"weight {i} lane 1 over 256")
    assert full and partial
    if not config["vertex_min"] >> 8:
        refused(VERTEX_MIN, 0x00010000, 0x1, config["vertex_min"], "vertex min lane 0 only")
    if not config["neutral_min"] >> 8:
        refused(NEUTRAL_MIN, 0x100, 0x1, config["neutral_min"], "neutral min lane 0 only")
    refused(DR2_PUPPI, 0x0300, 0x2, config["dr2_puppi"], "dr2 puppi lane 1 to 768 and up")
    refused(DR2_MIN, 0x0100, 0x2, config["dr2_min"], "dr2 min lane 1")

    run.at(run.start(3), *[op for op, _, _ in table])
    assert run.start(3) + 3 * len(table) < run.marker_cycle(32)
    run.checks.append(expect_responses(table))
    run.checks.append(expect_empty([]))
    run.checks.append(expect_headers({32: {"EPOCH": 0, "ORBIT_START": 1}}))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Meeting requests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_clears_meet_events(dut):
    """COUNTER_CLEAR against frame, orbit-error and framing increments, W1C against CRC, framing and upstream sets."""
    run = scenario(dut, "clears_meet_events", seed=1005, crossings=64, orbit=16, delay=30)
    last = run.num_track - 1
    run.crc_error(last, 10)
    run.run_length(0, 20, 3)
    run.upstream_empty(0, 30)
    run.run_length(0, 44, 5)
    run.finalize()
    header = run.header_cycle

    # W1C writes complete in the cycle of the set; COUNTER_CLEAR acts one cycle after its write
    crc_set = header(TRACK, last, 10) + 13 + 2
    run.sticky_clear(crc_set - 2, CRC_STICKY, 1 << (TRACK_STICKY_SHIFT + last))
    framing_set = header(CALO, 0, 20) + 3 + 2
    run.sticky_clear(framing_set - 2, FRAMING_STICKY, 1)
    upstream_set = run.start(30) + 14
    run.sticky_clear(upstream_set - 2, UPSTREAM_STICKY, 1)
    frame_count = run.start(36) + header_offset(run.num_calo)
    run.counter_clear(frame_count - 3)
    orbit_marker = run.marker_cycle(38) + 5
    run.orbit_error(orbit_marker)
    run.counter_clear(orbit_marker + 2 - 3)
    framing_count = header(CALO, 0, 44) + 5 + 2
    run.counter_clear(framing_count - 3)

    probe = [(read(CRC_STICKY, label="crc set wins"), 0, 1 << (TRACK_STICKY_SHIFT + last)),
             (read(FRAMING_STICKY, label="framing set wins"), 0, 1),
             (read(UPSTREAM_STICKY, label="upstream set wins"), 0, 1),
             (read(CROSSING_COUNT, label="clear wins over a frame"), 0, 0),
             (read(ORBIT_ERROR_COUNT, label="clear wins over an orbit error"), 0, 0),
             (read(CALO_FRAMING_COUNT, label="clear wins over a framing error"), 0, 0)]
    run.at(crc_set + 4, probe[0][0])
    run.at(framing_set + 4, probe[1][0])
    run.at(upstream_set + 4, probe[2][0])
    run.at(frame_count + 1, probe[3][0])
    run.at(orbit_marker + 3, probe[4][0])
    run.at(framing_count + 1, probe[5][0])
    crc_count = [(read(TRACK_CRC_COUNT + 4 * last, label="crc counted"), 0, 1)]
    run.at(crc_set + 8, crc_count[0][0])
    run.checks.append(expect_responses(probe + crc_count))
    run.checks.append(expect_empty([10, 20, 30, 44]))
    run.checks.append(check_final)
    await run_scenario(dut, run)
