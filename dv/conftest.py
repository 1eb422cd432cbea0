"""Put the shared testbench folders on the import path."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parent
for folder in ("common", "models"):
    sys.path.insert(0, str(DV / folder))
