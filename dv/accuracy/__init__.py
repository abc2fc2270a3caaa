"""Accuracy reference: sum-product decoding and FER measurement."""

import sys
from pathlib import Path

_DV = Path(__file__).resolve().parent.parent
for _path in (_DV, _DV / "model"):
    if str(_path) not in sys.path:
        sys.path.append(str(_path))
