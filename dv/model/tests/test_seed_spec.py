# =============================================================================
# test_seed_spec.py : slope and common-phase seeds of the model against the text
# =============================================================================
import subprocess
import sys
from pathlib import Path

CHECK = Path(__file__).resolve().parents[2] / "unit" / "chest" / "seed_spec_check.py"


def test_seed_model_follows_specification():
    run = subprocess.run([sys.executable, str(CHECK), "--count", "2000", "--jobs", "2"],
                         capture_output=True, text=True, timeout=600)
    lines = run.stdout.strip().splitlines()
    assert run.returncode == 0 and lines and lines[-1] == "PASS", run.stdout[-3000:] + run.stderr[-2000:]
