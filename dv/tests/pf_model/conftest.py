# =============================================================================
# conftest.py : import paths for the correlator model tests
# =============================================================================
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))
