#!/usr/bin/env python3
# =============================================================================
# gen_preempt.py
# Slice-engine suspension and resume vectors
# =============================================================================

import sys

from se_cases import preempt_cases, write_cases

if __name__ == "__main__":
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen_preempt.py OUTDIR")
    write_cases(preempt_cases(), sys.argv[1])
