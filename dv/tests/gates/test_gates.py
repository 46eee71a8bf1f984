# =============================================================================
# test_gates.py : random orbits on a synthesized netlist
# =============================================================================
import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Timer

sys.path.append(str(Path(__file__).resolve().parents[1] / "top"))

from common import scenario  # noqa: E402
from pjt_tb import run_scenario  # noqa: E402
from pjt_tb.stimulus import RESET_CYCLES  # noqa: E402

# Orbit lengths in crossings, each a multiple of 4 so that every receiver keeps its slot order
ORBITS = (8, 12, 8, 16)
SKEW = 20

# The synchronizer holds the block in reset for two more edges
RELEASE_CYCLES = RESET_CYCLES + 2


def build_of_netlist():
    """A netlist carries no parameters, so the build comes from the environment."""
    if os.environ.get("TAG_BUILD") not in ("0", "1"):
        raise RuntimeError("TAG_BUILD must be set to 0 or 1 for a netlist run")
    return int(os.environ["TAG_BUILD"])


async def unknown_outputs(dut, errors):
    """The scoreboard reads x as 0, so unknown output bits are caught here."""
    cycle = 0
    while True:
        await FallingEdge(dut.clk)
        await Timer(250, "ps")
        cycle += 1
        if cycle <= RELEASE_CYCLES:
            continue
        pins = {"out_valid": dut.out_valid, "out_data": dut.out_data, "apb_pready": dut.apb_pready,
                "apb_pslverr": dut.apb_pslverr}
        if all(str(pin.value) == "1" for pin in (dut.apb_psel, dut.apb_penable, dut.apb_pready)):
            pins["apb_prdata"] = dut.apb_prdata
        for name, pin in pins.items():
            if not pin.value.is_resolvable and len(errors) < 20:
                errors.append(f"cycle {cycle}: {name} is {pin.value}")


@cocotb.test()
async def test_gates_random_orbits(dut):
    build_of_netlist()
    seed = cocotb.RANDOM_SEED
    crossings = sum(ORBITS)
    run = scenario(dut, "gates_orbits", crossings=crossings, seed=seed, skew=SKEW, orbit=0)

    start = 0
    for length in ORBITS[:-1]:
        start += length
        run.orbit_marker(start)

    unknown = []
    monitor = cocotb.start_soon(unknown_outputs(dut, unknown))
    board = await run_scenario(dut, run)
    monitor.cancel()

    if unknown:
        raise AssertionError("unknown output bits after reset:\n" + "\n".join(unknown))
    frames = len(board.frames)
    if frames < crossings:
        raise AssertionError(f"{frames} frames for {crossings} crossings")
    dut._log.info(f"{frames} frames over {len(ORBITS)} orbits of {list(ORBITS)} crossings, "
                  f"{board.jets_checked} jets checked, no unknown output bits after reset")
