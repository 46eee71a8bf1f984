# =============================================================================
# test_pf_registers.py : access rules, shadows, epoch and clears
# =============================================================================
import cocotb

from common import check_final, check_latency, expect_empty, expect_headers, expect_responses, scenario
from pjt_pf_tb import CALO, run_scenario
from pjt_pf_tb.stimulus import (ALIGN_DELAY, ALIGN_STICKY, ALPHA_OFFSET, APPLY_HOLD, BLOCK_ID, BLOCK_VERSION, CALO_ALIGN_COUNT,
                                CALO_FRAMING_COUNT, CALO_MASK, CONTROL, CROSSING_COUNT, DR2_LINK,
                                DR2_MIN, DR2_PUPPI, ETA_OFFSET, FRAMING_STICKY, ID, NEUTRAL_MIN, PT_MIN,
                                QUALITY_MIN, SHADOW_FIELDS, SIZE, STATUS, STATUS_EPOCH, STATUS_LOCKED,
                                STATUS_MARKER_PENDING, TRACK_ALIGN_COUNT, TRACK_MASK, UPSTREAM_STICKY, VERSION,
                                VERTEX_MIN, WEIGHT, WEIGHT_ONE, WEIGHTS, config_writes, read, register_offsets, write)

UNMAPPED = (0x00C, 0x01C, 0x05C, 0x070, 0x090, 0x0B8, 0x130, 0x170, 0x3FC, 0x500, 0xFFC)


def reset_values(num_calo, num_track):
    values = {addr: 0 for addr in register_offsets(num_calo, num_track)}
    values.update({ID: BLOCK_ID, VERSION: BLOCK_VERSION, SIZE: num_calo | (num_track << 8)})
    for _, addr, _, reset, _, _ in SHADOW_FIELDS:
        values[addr] = reset
    for i in range(WEIGHTS):
        values[WEIGHT + 4 * i] = WEIGHT_ONE
    return values


@cocotb.test()
async def test_reset_values_and_map(dut):
    """Every register at its reset value, low address bits ignored, and every unmapped address refused."""
    run = scenario(dut, "reset_values_and_map", seed=501, crossings=16, orbit=8)
    num_calo, num_track = run.num_calo, run.num_track
    table = [(read(addr, label="reset value"), 0, value) for addr, value in reset_values(num_calo, num_track).items()]
    table += [(read(ID + 1, label="low bits"), 0, BLOCK_ID), (read(VERSION + 3, label="low bits"), 0, BLOCK_VERSION)]
    absent = [ETA_OFFSET + 4 * p for p in range(num_calo, 4)]
    absent += [base + 4 * p for base in (CALO_FRAMING_COUNT, CALO_ALIGN_COUNT) for p in range(num_calo, 4)]
    absent += [TRACK_ALIGN_COUNT + 4 * t for t in range(num_track, 4)]
    for addr in UNMAPPED + tuple(absent):
        table.append((read(addr, label="unmapped"), 1, 0))
        table.append((write(addr, 0x5A5A5A5A, label="unmapped"), 1, None))
    run.finalize(setup=[op for op, _, _ in table] + run.setup_ops())
    run.checks.append(expect_responses(table))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_refused_writes_and_strobes(dut):
    """Refused values and read-only writes answer PSLVERR with no effect; strobes merge before the range check."""
    run = scenario(dut, "refused_writes_and_strobes", seed=502, crossings=16, orbit=8)
    num_calo, num_track = run.num_calo, run.num_track
    table = []

    def refused(addr, data, strb, kept, label):
        table.append((write(addr, data, strb=strb, label=label), 1, None))
        table.append((read(addr, label=label), 0, kept))

    def taken(addr, data, strb, value, label):
        table.append((write(addr, data, strb=strb, label=label), 0, None))
        table.append((read(addr, label=label), 0, value))

    # Out of range and read-only
    refused(VERTEX_MIN, 0, 0xF, 1, "vertex min 0")
    refused(VERTEX_MIN, 0xFFC00000, 0xF, 1, "vertex min 0 under junk")
    refused(NEUTRAL_MIN, 0, 0xF, 1, "neutral min 0")
    refused(DR2_LINK, 256, 0xF, 64, "dr2 link 256")
    refused(DR2_PUPPI, 300, 0xF, 255, "dr2 puppi 300")
    refused(DR2_MIN, 0, 0xF, 1, "dr2 min 0")
    refused(DR2_MIN, 256, 0xF, 1, "dr2 min 256")
    refused(ETA_OFFSET + 4 * (num_calo - 1), 115, 0xF, 0, "eta offset 115")
    refused(WEIGHT + 4 * 7, 257, 0xF, WEIGHT_ONE, "weight 257")
    for addr, value in ((ID, BLOCK_ID), (VERSION, BLOCK_VERSION), (SIZE, num_calo | num_track << 8), (STATUS, 0),
                        (CROSSING_COUNT, 0), (CALO_ALIGN_COUNT, 0)):
        refused(addr, 0xFFFFFFFF, 0xF, value, "read-only")

    # Byte strobes, with the range check on the merged field
    refused(WEIGHT + 4 * 3, 0x01, 0x1, WEIGHT_ONE, "weight 0x100 merged to 257")
    taken(WEIGHT + 4 * 4, 0, 0x2, 0, "weight high lane cleared")
    refused(WEIGHT + 4 * 5, 0xFFFFFF80, 0x1, WEIGHT_ONE, "weight 0x100 merged to 0x180")
    taken(WEIGHT + 4 * 4, 0xFFFFFF80, 0x1, 0x80, "weight low lane")
    refused(ETA_OFFSET, 0x73, 0x1, 0, "eta offset 115 in lane 0")
    taken(ETA_OFFSET, 0x7F00, 0x2, 0, "eta offset lane 1 only")
    refused(DR2_LINK, 0x100, 0x2, 64, "dr2 link merged to 320")
    taken(DR2_LINK, 0xFFFF0010, 0xF, 16, "dr2 link with junk above")
    taken(DR2_PUPPI, 0x40, 0x1, 0x40, "dr2 puppi low lane")
    taken(ALPHA_OFFSET, 0xFFFFFF05, 0x1, 0x05, "alpha offset low lane")
    taken(VERTEX_MIN, 0, 0x2, 1, "vertex min lane 1")
    taken(VERTEX_MIN, 0x00123456, 0x4, 0x120001, "vertex min lane 2")
    taken(PT_MIN, 0xFFFFFFFF, 0x3, 0x1FFF, "pt min two lanes")
    taken(QUALITY_MIN, 0xFF, 0x0, 0, "no lanes")
    taken(ALIGN_DELAY, 0x1FF, 0x1, 0xFF, "align delay")
    taken(CALO_MASK, 0xFF, 0xF, (1 << num_calo) - 1, "calo mask of absent inputs")
    taken(TRACK_MASK, 0xFF, 0xF, (1 << num_track) - 1, "track mask of absent links")
    taken(CONTROL, APPLY_HOLD | 0xF0, 0xF, APPLY_HOLD, "apply hold")
    taken(CONTROL, 0, 0xF, 0, "hold off")
    for addr in (FRAMING_STICKY, ALIGN_STICKY, UPSTREAM_STICKY):
        taken(addr, 0xFFFFFFFF, 0xF, 0, "w1c while clear")

    # Every shadow and ALIGN_DELAY loaded again before the lock
    setup = [op for op, _, _ in table] + [write(ALIGN_DELAY, run.delay, label="align delay")]
    setup += config_writes(run.config, num_calo, num_track)
    run.finalize(setup=setup)
    run.checks.append(expect_responses(table))
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_shadow_apply_and_hold(dut):
    """Shadow writes just before and at s(0), APPLY_HOLD over one marker, and STATUS around the markers."""
    run = scenario(dut, "shadow_apply_and_hold", seed=503, crossings=80, orbit=16, delay=60)
    run.finalize()
    start = run.start

    # DZ_MAX done in s(16) - 1 is applied at 16; PT_MIN done in s(32) waits, held over 48, until 64
    run.change_config(start(16) - 3, {"dz_max": 8})
    run.change_config(start(32) - 2, {"pt_min": 20})
    run.hold(48)
    run.change_config(start(40), {"quality_min": 6})
    status = [(read(STATUS, label="locked"), 0, STATUS_LOCKED | STATUS_EPOCH),
              (read(STATUS, label="pending"), 0, STATUS_LOCKED | STATUS_MARKER_PENDING),
              (read(STATUS, label="held"), 0, STATUS_LOCKED | STATUS_EPOCH),
              (read(CONTROL, label="hold set"), 0, APPLY_HOLD)]
    run.at(start(2), status[0][0])
    run.at(run.marker_cycle(32) + 2, status[1][0])
    run.at(start(50), status[2][0])
    run.at(start(48) - 20, status[3][0])
    epochs = {0: 1, 16: 0, 31: 0, 32: 1, 48: 1, 63: 1, 64: 0}
    run.checks.append(expect_headers({b: {"EPOCH": epoch} for b, epoch in epochs.items()}))
    run.checks.append(expect_responses(status))
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings))
    run.checks.append(check_final)

    def banks(board):
        """Stimulus check: the planned banks change where intended."""
        plan = board.scenario
        dz_max, pt_min = plan.config["dz_max"], plan.config["pt_min"]
        wanted = {15: (dz_max, pt_min), 16: (8, pt_min), 47: (8, pt_min), 48: (8, pt_min), 64: (8, 20)}
        errors = []
        for b, (dz_max, pt_min) in wanted.items():
            bank = plan.bank_config(b)
            if (bank["dz_max"], bank["pt_min"]) != (dz_max, pt_min):
                errors.append(f"plan: crossing {b} bank has DZ_MAX {bank['dz_max']} PT_MIN {bank['pt_min']}")
        return errors

    run.checks.append(banks)
    await run_scenario(dut, run)


@cocotb.test()
async def test_clears_meeting_events(dut):
    """A sticky set meeting its write 1 to clear, and an increment meeting COUNTER_CLEAR."""
    run = scenario(dut, "clears_meeting_events", seed=504, crossings=40, orbit=20)
    last = run.num_calo - 1
    run.silence(CALO, last, 10, 11)
    run.silence(CALO, 0, 20, 21)
    run.silence(CALO, last, 30, 31)
    run.finalize()

    # Alignment errors are recorded in s + 14
    run.sticky_clear(run.start(10) + 14 - 2, ALIGN_STICKY, 1 << last)
    run.counter_clear(run.start(20) + 14 - 3)
    run.sticky_clear(run.start(25), ALIGN_STICKY, 0xFF)
    probe = [(read(ALIGN_STICKY, label="set wins"), 0, 1 << last),
             (read(CALO_ALIGN_COUNT, label="clear wins"), 0, 0),
             (read(CONTROL, label="pulses read zero"), 0, 0)]
    run.at(run.start(12), probe[0][0])
    run.at(run.start(22), probe[1][0], probe[2][0])
    run.checks.append(expect_responses(probe))
    run.checks.append(expect_empty([10, 20, 30]))
    run.checks.append(check_final)
    await run_scenario(dut, run)
