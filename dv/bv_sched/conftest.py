import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

# the simulator inherits this path, so the environment, the model and the test modules import there too
for path in (HERE / "tests", HERE, HERE.parent):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
