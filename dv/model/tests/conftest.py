# =============================================================================
# conftest.py
# Shared fixtures of the reference model tests
# =============================================================================

import os
import sys

REPOSITORY = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
if REPOSITORY not in sys.path:
    sys.path.insert(0, REPOSITORY)
