import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]

# the simulator inherits this path, so tb, model and the test modules import there too
for path in (DV / "tests", DV):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
