"""Information-bottleneck table designer for the Kladno-LDPC decoder."""

import sys
from pathlib import Path

# The profile image writer lives in the reference model package beside us.
_MODEL = Path(__file__).resolve().parent.parent / "model"
if _MODEL.is_dir() and str(_MODEL) not in sys.path:
    sys.path.append(str(_MODEL))
