# =============================================================================
# conftest.py : shared helpers on the path of every testbench
# =============================================================================

import sys
from pathlib import Path

DV = str(Path(__file__).resolve().parent)
if DV not in sys.path:
    sys.path.insert(0, DV)
