# =============================================================================
# test_top_config.py : shadow registers, apply hold, register access, reset
# =============================================================================
import cocotb

from common import expect_headers, quiet, scenario, with_shower
from pjt_tb import run_scenario
from pjt_tb.stimulus import (APPLY_HOLD, BUILD, CONTROL, CROSSING, HEADER_DELAY, ID, LINK_MASK, SEED_THRESHOLD,
                             STATUS, VERSION, VETO_FRACTION, WINDOW, ApbOp)

HUNT_LIMIT = 210


@cocotb.test()
async def test_shadow_writes_at_marker(dut):
    run = scenario(dut, "shadow_writes", crossings=56, skew=24, orbit=16)
    writes = [ApbOp(True, LINK_MASK, 1 << 6, label="mask"),
              ApbOp(True, SEED_THRESHOLD, 30, label="threshold"),
              ApbOp(True, VETO_FRACTION, 20, label="fraction")]
    run.burst(run.start(14), writes)
    run.change_config(16, mask=1 << 6, threshold=30, fraction=20)

    # Errors and jets on both sides of the apply
    run.corrupt(6, 15)
    run.lose(6, 16, [3])
    for n in (15, 16):
        run.set_map(n, *with_shower(with_shower(quiet(), 5, 6, 420), 9, 12, 300, spread=0.5))

    # A write completing in the apply cycle waits for the next apply
    run.burst(run.start(32) - 2, [ApbOp(True, SEED_THRESHOLD, 25, label="late threshold")])
    run.change_config(48, threshold=25)
    run.checks.append(expect_headers({
        15: {"empty": 1, "bad_mask": 1 << 6, "link_mask": 0, "epoch": 1},
        16: {"empty": 0, "bad_mask": 1 << 6, "link_mask": 1 << 6, "epoch": 0},
        17: {"empty": 0, "bad_mask": 0, "link_mask": 1 << 6, "epoch": 0},
        32: {"epoch": 1},
        48: {"epoch": 0},
    }))
    await run_scenario(dut, run)


@cocotb.test()
async def test_apply_hold(dut):
    run = scenario(dut, "apply_hold", crossings=50, skew=24, orbit=16)
    run.burst(run.start(12), [ApbOp(True, CONTROL, APPLY_HOLD, label="hold"),
                              ApbOp(True, SEED_THRESHOLD, 40, label="threshold"),
                              ApbOp(True, LINK_MASK, 1 << 2, label="mask")])
    run.burst(run.start(18), [ApbOp(True, VETO_FRACTION, 10, label="fraction"),
                              ApbOp(True, CONTROL, 0, label="release")])
    run.change_config(32, threshold=40, mask=1 << 2, fraction=10)
    run.checks.append(expect_headers({
        15: {"epoch": 1, "link_mask": 0},
        16: {"epoch": 1, "link_mask": 0, "orbit_start": 1},
        31: {"epoch": 1, "link_mask": 0},
        32: {"epoch": 0, "link_mask": 1 << 2, "orbit_start": 1},
    }))
    await run_scenario(dut, run)


@cocotb.test()
async def test_register_access(dut):
    run = scenario(dut, "register_access", crossings=8)
    ops = [ApbOp(False, ID), ApbOp(False, VERSION), ApbOp(False, BUILD), ApbOp(False, 0x0FC, label="unmapped"),
           ApbOp(True, ID, 0x1234, label="read-only"), ApbOp(True, SEED_THRESHOLD, 0x1FF, strobe=0x1, label="lane"),
           ApbOp(False, SEED_THRESHOLD), ApbOp(True, SEED_THRESHOLD, 16)]
    run.burst(run.start(2), ops)
    tag = run.tag_build

    def check(board):
        errors = []
        reads = {op.label or hex(op.addr): op for op in ops}
        want = {ID: 0x504A5450, VERSION: 0x00010001, BUILD: tag | (14 << 8) | (18 << 16)}
        for op in ops[:3]:
            if op.result != want[op.addr]:
                errors.append(f"register {op.addr:#x}: read {op.result}, expected {want[op.addr]:#x}")
        unmapped = [slverr for cycle, addr, value, slverr in board.recorder.reads if addr == 0x0FC]
        if unmapped != [1]:
            errors.append(f"read outside the map: PSLVERR {unmapped}")
        if reads["lane"].result is None:
            errors.append("byte-lane write never completed")
        read_only = [slverr for cycle, addr, slverr in board.recorder.write_errors if addr == ID]
        if read_only != [1]:
            errors.append(f"write to ID: PSLVERR {read_only}, expected [1]")
        if ops[6].result != 0xFF:
            errors.append(f"SEED_THRESHOLD after a lane-0 write of 0x1FF reads {ops[6].result}, expected 0xff")
        return errors

    run.checks.append(check)
    await run_scenario(dut, run)


@cocotb.test()
async def test_reset_then_access_first_cycle(dut):
    run = scenario(dut, "reset_first_access", crossings=10, skew=20)
    tag = run.tag_build
    first = run.start(6) + HEADER_DELAY[tag] + 8
    last = first + 6
    run.reset(first, last)
    read = ApbOp(False, ID, label="first read")
    write = ApbOp(True, SEED_THRESHOLD, 20, label="write after reset")
    run.burst(last, [read])
    run.burst(last + 30, [write])
    run.burst(first - 40, [ApbOp(True, SEED_THRESHOLD, 50, label="before reset")])
    relock = -(-(last + 2 + HUNT_LIMIT + 5 + WINDOW - run.origin) // CROSSING)
    relock = run.lock(relock)
    run.change_config(relock, threshold=20)

    def check(board):
        errors = []
        if read.result != 0x504A5450:
            errors.append(f"first read after reset returned {read.result}")
        if getattr(read, "done", None) is None or read.done < last + 2:
            errors.append(f"first access after reset completed in cycle {getattr(read, 'done', None)}, "
                          f"the reset is released two edges after cycle {last}")
        ready = [cycle for cycle in range(first + 1, last + 2) if board.recorder.pready[cycle]]
        if ready:
            errors.append(f"apb_pready high in reset at cycles {ready}")
        return errors

    run.checks.append(check)
    await run_scenario(dut, run)
