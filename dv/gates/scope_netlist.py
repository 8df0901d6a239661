#!/usr/bin/env python3
# =============================================================================
# scope_netlist.py
# Gives a hierarchical netlist the scopes the testbench probes
# =============================================================================
"""Rewrites the top of a one-engine netlist for the top-level testbench.

The testbench passes the build parameters to jk_cabac and probes the engine
as u_dut.gen_engine[0].engine. The netlist's top has no parameters and names
the engine instance after the flattened generate block, so the parameters
are declared (and not used) and the instance is put back in a loop of one.
"""

import re
import sys


def main():
    if len(sys.argv) != 6:
        print("usage: scope_netlist.py NETLIST OUT ENGINES CHANNELS MAX_WIDTH", file=sys.stderr)
        return 2
    source, target, engines, channels, max_width = sys.argv[1:]
    if engines != "1":
        print("scope_netlist.py: only one-engine builds are rewritten", file=sys.stderr)
        return 1
    text = open(source).read()

    header = re.search(r"^module jk_cabac\s*\(", text, re.M)
    if not header:
        print(f"scope_netlist.py: no module jk_cabac in {source}", file=sys.stderr)
        return 1
    text = (text[:header.start()]
            + f"module jk_cabac #(\n  parameter NUM_ENGINES = {engines},\n"
            + f"  parameter NUM_CHANNELS = {channels},\n  parameter MAX_WIDTH = {max_width}\n) ("
            + text[header.end():])

    body_start = header.start()
    body_end = text.index("endmodule", body_start)
    instance = re.compile(r"^(\s*)(\S+)\s+\\gen_engine\[0\]\.engine\s+\((.*?)\);\n",
                          re.M | re.S)
    match = instance.search(text, body_start, body_end)
    if not match:
        print("scope_netlist.py: no instance gen_engine[0].engine in jk_cabac", file=sys.stderr)
        return 1
    loop = (f"  genvar engine_index;\n"
            f"  for (engine_index = 0; engine_index < 1; engine_index = engine_index + 1)"
            f" begin : gen_engine\n"
            f"    {match.group(2)} engine ({match.group(3)});\n"
            f"  end\n")
    text = text[:match.start()] + loop + text[match.end():]
    open(target, "w").write(text)
    print(f"scope_netlist.py: engine {match.group(2)} in gen_engine[0], parameters declared")
    return 0


if __name__ == "__main__":
    sys.exit(main())
