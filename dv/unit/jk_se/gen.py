#!/usr/bin/env python3
# =============================================================================
# gen.py
# Slice-engine test vectors, default build
# =============================================================================

import sys

from se_cases import main_cases, write_cases

if __name__ == "__main__":
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen.py OUTDIR")
    write_cases(main_cases(), sys.argv[1])
