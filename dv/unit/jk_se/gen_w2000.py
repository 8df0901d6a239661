#!/usr/bin/env python3
# =============================================================================
# gen_w2000.py
# Slice-engine test vectors, MAX_WIDTH 2000 build
# =============================================================================

import sys

from se_cases import wide_cases, write_cases

if __name__ == "__main__":
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen_w2000.py OUTDIR")
    write_cases(wide_cases(), sys.argv[1])
