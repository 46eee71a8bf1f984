# =============================================================================
# __init__.py : top-level testbench of Pericona-JTP
# =============================================================================
from .maps import MapMaker
from .stimulus import Scenario, Fault
from .env import run_scenario

__all__ = ["MapMaker", "Scenario", "Fault", "run_scenario"]
