# =============================================================================
# __init__.py : top-level testbench of the particle-flow correlator
# =============================================================================
from .env import run_scenario, sizes
from .plan import CALO, TRACK, Scenario
from .scoreboard import candidate_fields, header_fields

__all__ = ["CALO", "TRACK", "Scenario", "run_scenario", "sizes", "candidate_fields", "header_fields"]
