# =============================================================================
# test_ensemble_file.py : the committed test ensemble regenerates exactly
# =============================================================================
import os
import subprocess
import sys
from pathlib import Path

CASES = Path(__file__).resolve().parents[1] / "cases" / "bdt_ensemble"
MODEL = Path(__file__).resolve().parents[2] / "model"


def test_ensemble_regenerates():
    result = subprocess.run([sys.executable, "make_ensemble.py", "--check"], cwd=CASES,
                            env=dict(os.environ, PYTHONPATH=f"{CASES}:{MODEL}"),
                            capture_output=True, text=True, timeout=600)
    assert result.returncode == 0, result.stdout[-2000:] + result.stderr[-2000:]
