#!/usr/bin/env python3
# =============================================================================
# gen_gang_header.py
# Slice-engine vectors of a later slice's failing table entries
# =============================================================================

import sys

from se_cases import gang_header_cases, write_cases

if __name__ == "__main__":
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen_gang_header.py OUTDIR")
    write_cases(gang_header_cases(), sys.argv[1])
