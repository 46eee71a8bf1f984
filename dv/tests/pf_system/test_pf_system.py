# =============================================================================
# test_pf_system.py : jet processor and track links feeding the correlator
# =============================================================================
import cocotb
import numpy as np

from pf_system_env import run_pf_system
from pf_system_plan import PfSystemPlan
from pjt_pf_model import Bank


def ramp_weights(low, step):
    return [min(256, low + step * index) for index in range(64)]


@cocotb.test()
async def test_pf_system_late_edge(dut):
    """Cluster frame and one track link at the late edge of their windows, so the latency is L."""
    bank = Bank(quality_min=2, pt_min=2, vertex_pt_cap=200, vertex_min=16, dz_max=40, alpha_offset=150,
                weight=ramp_weights(64, 4))
    plan = PfSystemPlan("late_edge", seed=1, orbit=12, processor_delay=10, skew=20, slack=0,
                        track_offsets=(-3, -17), bank=bank)
    await run_pf_system(dut, plan)


@cocotb.test()
async def test_pf_system_early_inputs(dut):
    """Inputs early in their windows, a global eta offset, and a second bank from the second orbit."""
    rng = np.random.default_rng(2)
    bank = Bank(quality_min=1, pt_min=3, vertex_min=24, dz_max=36, dr2_link=48, calo_scale=150, alpha_offset=155,
                eta_offset=[37, 0, 0, 0], weight=[int(value) for value in rng.integers(0, 257, 64)])
    second = bank.copy()
    second.dz_max = 24
    second.dr2_link = 80
    second.dr2_min = 4
    second.calo_scale = 110
    second.puppi_pt_cap = 60
    second.alpha_offset = 165
    second.neutral_min = 4
    second.puppi_min = 3
    second.weight = [4 * index if index % 2 == 0 else value for index, value in enumerate(bank.weight)]
    plan = PfSystemPlan("early_inputs", seed=2, orbit=16, processor_delay=30, skew=36, slack=9,
                        track_offsets=(-44, -26), bank=bank, second_bank=second, cluster_threshold=28)
    await run_pf_system(dut, plan)
