import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
for path in (DV / "model", DV):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
