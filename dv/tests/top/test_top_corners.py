# =============================================================================
# test_top_corners.py : directed clustering corner cases
# =============================================================================
import cocotb

from common import MapMaker, quiet, scenario, with_shower
from pjt_tb import run_scenario
from pjt_tb.scoreboard import header_fields, jet_fields


def leading_jet(board, n):
    from common import frame_of

    frame = frame_of(board, n)
    if frame is None:
        return None, [f"crossing {n}: no frame"]
    return jet_fields(frame[1][1]), []


@cocotb.test()
async def test_phi_wrap_jet(dut):
    run = scenario(dut, "phi_wrap", skew=20)
    for n, phi in ((2, 0), (3, 17), (4, 1)):
        run.set_map(n, *with_shower(quiet(), 6, phi, 400))

    def straddles(board):
        errors = []
        for n, phi in ((2, 0), (3, 17), (4, 1)):
            jet, missing = leading_jet(board, n)
            errors += missing
            if jet and (jet["eta"], jet["phi"]) != (6, phi):
                errors.append(f"crossing {n}: leading jet at {jet['eta']},{jet['phi']}, shower at 6,{phi}")
        return errors

    run.checks.append(straddles)
    await run_scenario(dut, run)


@cocotb.test()
async def test_equal_plateau(dut):
    run = scenario(dut, "plateau")
    ecal, hcal = MapMaker.empty()
    ecal[4:7, 8:11] = 100
    run.set_map(2, ecal, hcal)
    ecal, hcal = MapMaker.empty()
    ecal[9, :] = 60
    ecal[2, 3:5] = 80
    run.set_map(3, ecal, hcal)
    ecal, hcal = MapMaker.empty()
    ecal[5:7, 0] = 50
    ecal[5:7, 17] = 50
    run.set_map(4, ecal, hcal)
    await run_scenario(dut, run)


@cocotb.test()
async def test_saturated_map(dut):
    run = scenario(dut, "saturated")
    ecal, hcal = MapMaker.empty()
    run.set_map(2, ecal + 255, hcal + 255)
    ecal, hcal = MapMaker.empty()
    ecal[:, :] = 255
    hcal[:, :] = 255
    ecal[7, 5] = 254
    run.set_map(3, ecal, hcal)
    run.set_map(4, *with_shower((ecal * 0 + 250, hcal * 0 + 250), 0, 0, 1000))
    await run_scenario(dut, run)


@cocotb.test()
async def test_crc_failure_then_clean(dut):
    run = scenario(dut, "crc_once", skew=30)
    run.corrupt(5, 3)

    def one_empty(board):
        errors = []
        from common import frame_of

        for n in range(1, 9):
            frame = frame_of(board, n)
            if frame is None:
                errors.append(f"crossing {n}: no frame")
                continue
            header = header_fields(frame[1][0])
            want = 1 << 5 if n == 3 else 0
            if header["bad_mask"] != want or header["empty"] != int(n == 3):
                errors.append(f"crossing {n}: bad mask {header['bad_mask']:#x}, empty {header['empty']}")
        return errors

    run.checks.append(one_empty)
    await run_scenario(dut, run)


@cocotb.test()
async def test_eta_edge_jet(dut):
    run = scenario(dut, "eta_edge")
    run.set_map(2, *with_shower(quiet(), 0, 9, 450))
    run.set_map(3, *with_shower(quiet(), 13, 4, 450))
    run.set_map(4, *with_shower(with_shower(quiet(), 13, 17, 480), 0, 0, 470))
    run.set_map(5, *with_shower(quiet(), 1, 12, 450, spread=0.6))

    def at_edge(board):
        errors = []
        for n, where in ((2, (0, 9)), (3, (13, 4))):
            jet, missing = leading_jet(board, n)
            errors += missing
            if jet and (jet["eta"], jet["phi"]) != where:
                errors.append(f"crossing {n}: leading jet at {jet['eta']},{jet['phi']}, expected {where}")
        return errors

    run.checks.append(at_edge)
    await run_scenario(dut, run)


@cocotb.test()
async def test_fewer_than_six_seeds(dut):
    run = scenario(dut, "few_seeds")
    ecal, hcal = MapMaker.empty()
    run.set_map(1, ecal, hcal)
    base = quiet()
    run.set_map(2, *with_shower(base, 5, 5, 300))
    run.set_map(3, *with_shower(with_shower(base, 2, 2, 300), 10, 12, 200))
    three = with_shower(with_shower(with_shower(base, 2, 2, 300), 10, 12, 200), 7, 7, 250)
    run.set_map(4, *three)
    run.set_map(5, *with_shower(with_shower(three, 12, 1, 120), 4, 15, 90))
    ecal, hcal = MapMaker.empty()
    ecal[3, 3] = 15
    run.set_map(6, ecal, hcal)

    def counts(board):
        from common import frame_of

        errors = []
        for n, count in ((1, 0), (2, 1), (3, 2), (4, 3), (6, 0)):
            frame = frame_of(board, n)
            if frame is None:
                errors.append(f"crossing {n}: no frame")
            elif header_fields(frame[1][0])["jet_count"] != count:
                errors.append(f"crossing {n}: JET_COUNT {header_fields(frame[1][0])['jet_count']}, expected {count}")
        return errors

    run.checks.append(counts)
    await run_scenario(dut, run)
