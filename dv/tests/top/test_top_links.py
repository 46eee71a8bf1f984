# =============================================================================
# test_top_links.py : link faults, framing recovery and reset under traffic
# =============================================================================
import cocotb

from common import frame_of, scenario
from pjt_tb import run_scenario
from pjt_tb.scoreboard import header_fields
from pjt_tb.stimulus import CROSSING, HEADER_DELAY, WINDOW

HUNT_LIMIT = 210


def masks(board, crossings, bad=None, empty=None):
    """Bad-link mask and EMPTY of each listed crossing."""
    errors = []
    for n in crossings:
        frame = frame_of(board, n)
        if frame is None:
            errors.append(f"crossing {n}: no frame")
            continue
        header = header_fields(frame[1][0])
        want_bad = bad(n) if callable(bad) else bad
        want_empty = empty(n) if callable(empty) else empty
        if want_bad is not None and header["bad_mask"] != want_bad:
            errors.append(f"crossing {n}: bad mask {header['bad_mask']:#x}, expected {want_bad:#x}")
        if want_empty is not None and header["empty"] != want_empty:
            errors.append(f"crossing {n}: EMPTY {header['empty']}, expected {want_empty}")
    return errors


def only(n_bad, link):
    return lambda n: (1 << link) if n == n_bad else 0


@cocotb.test()
async def test_reset_mid_traffic(dut):
    run = scenario(dut, "reset_mid_traffic", crossings=12, skew=30)
    tag = run.tag_build

    # Reset in the output gap after crossing 9's frame
    first = run.start(9) + HEADER_DELAY[tag] + 8
    last = first + 5
    run.reset(first, last)
    hunted = last + 2 + HUNT_LIMIT + 3
    relock = -(-(hunted + 2 + WINDOW - run.origin - 2 - run.extra) // CROSSING)
    relock = run.lock(relock)
    run.checks.append(lambda board: masks(board, range(relock, relock + 12), bad=0, empty=0))
    run.checks.append(lambda board: masks(board, range(0, 9), bad=0, empty=0))
    await run_scenario(dut, run)


@cocotb.test()
async def test_lost_word(dut):
    run = scenario(dut, "lost_word", crossings=14, skew=25)
    run.lose(4, 3, [5])
    run.lose(12, 8, [0])
    run.checks.append(lambda board: masks(board, range(0, 14),
                                          bad=lambda n: {3: 1 << 4, 8: 1 << 12}.get(n, 0),
                                          empty=lambda n: int(n in (3, 8))))
    await run_scenario(dut, run)


@cocotb.test()
async def test_lost_word_13(dut):
    run = scenario(dut, "lost_word_13", crossings=14, skew=25)
    run.lose(4, 5, [13])
    run.checks.append(lambda board: masks(board, range(0, 14), bad=only(5, 4), empty=lambda n: int(n == 5)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_lost_words_7_to_13(dut):
    run = scenario(dut, "lost_words_7_to_13", crossings=14, skew=25)
    run.lose(7, 4, range(7, 14))
    run.checks.append(lambda board: masks(board, range(0, 14), bad=only(4, 7), empty=lambda n: int(n == 4)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_link_slip(dut):
    offsets = [5] * 18
    offsets[0] = 0
    offsets[9] = 12
    run = scenario(dut, "link_slip", crossings=36, skew=offsets)
    slip = run.origin + CROSSING * 4 - 12 + 6
    run.slip(9, slip)
    recovered = 4 + 2 + HUNT_LIMIT // CROSSING + 2
    run.checks.append(lambda board: masks(board, range(0, 4), bad=0, empty=0))
    run.checks.append(lambda board: masks(board, range(recovered, 36), bad=0, empty=0))
    await run_scenario(dut, run)


@cocotb.test()
async def test_dead_link_masked(dut):
    run = scenario(dut, "dead_link_masked", crossings=10, skew=10)
    run.kill(11)
    run.configure(mask=1 << 11)
    run.finalize()
    run.checks.append(lambda board: masks(board, range(0, 10), bad=1 << 11, empty=0))
    await run_scenario(dut, run)


@cocotb.test()
async def test_dead_link_unmasked(dut):
    run = scenario(dut, "dead_link_unmasked", crossings=10, skew=10)
    run.kill(11)
    run.checks.append(lambda board: masks(board, range(0, 10), bad=1 << 11, empty=1))
    await run_scenario(dut, run)


@cocotb.test()
async def test_wrong_bunch_counter(dut):
    run = scenario(dut, "wrong_bc", crossings=10, skew=10)
    run.wrong_bc(2, 4, 77)
    run.checks.append(lambda board: masks(board, range(0, 10), bad=only(4, 2), empty=lambda n: int(n == 4)))
    await run_scenario(dut, run)
