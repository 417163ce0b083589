# =============================================================================
# conftest.py : model self-test fixtures
# =============================================================================

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))


@pytest.fixture(scope="session")
def galois_bch():
    # A missing galois package fails the tests that need it.
    import galois

    field = galois.GF(2**10, irreducible_poly=0x409)
    alpha = field(2)
    code = galois.BCH(1023, 993, extension_field=field, alpha=alpha)
    return galois, code
