# =============================================================================
# __init__.py : top-level testbench of the trigger classifier
# =============================================================================
from .env import run_scenario, sizes
from .plan import Scenario
from .scoreboard import beat_fields, describe_beat, input_frames

__all__ = ["Scenario", "run_scenario", "sizes", "beat_fields", "describe_beat", "input_frames"]
