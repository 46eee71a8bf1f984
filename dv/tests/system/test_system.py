# =============================================================================
# test_system.py : two jet processors feeding a two-input classifier
# =============================================================================
import cocotb

from system_env import run_system
from system_plan import SystemPlan


def engines(dut):
    try:
        return int(dut.NUM_ENGINES.value)
    except (AttributeError, TypeError, ValueError) as error:
        raise RuntimeError("NUM_ENGINES is not visible on the system top") from error


@cocotb.test()
async def test_system_equal_delays(dut):
    """Equal processor delays, so the tag build arrives 24 cycles after the cluster build."""
    plan = SystemPlan(engines(dut), "equal_delays", seed=1, orbit=28, delays=(12, 12), skews=(20, 30))
    await run_system(dut, plan)


@cocotb.test()
async def test_system_cluster_late(dut):
    """Cluster build latest, classifier delay above the minimum, seed threshold changed."""
    plan = SystemPlan(engines(dut), "cluster_late", seed=2, orbit=24, delays=(44, 0), skews=(36, 12), extra=5,
                      tree_count=14 * engines(dut) - 3, cluster_threshold=28)
    await run_system(dut, plan)
