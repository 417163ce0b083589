# =============================================================================
# conftest.py : import paths of the top-level testbench
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for p in (HERE, HERE.parents[0] / "model"):
    if str(p) not in sys.path:
        sys.path.insert(0, str(p))

collect_ignore = ["top_tests.py"]
