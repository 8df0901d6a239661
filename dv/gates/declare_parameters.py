#!/usr/bin/env python3
# =============================================================================
# declare_parameters.py
# Gives a netlist's top the build parameters of jk_cabac
# =============================================================================
"""Declares the build parameters on the top module of a netlist.

The testbenches instantiate jk_cabac with NUM_ENGINES, NUM_CHANNELS and
MAX_WIDTH, and the AXI checker is bound with them. A netlist's top has no
parameters, so they are declared with the build's values and not used, and
an initial block stops the run when an instance passes other values.

usage: declare_parameters.py NETLIST OUT NAME=VALUE..
"""

import re
import sys

PARAMETERS = ("NUM_ENGINES", "NUM_CHANNELS", "MAX_WIDTH")


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip().splitlines()[-1], file=sys.stderr)
        return 2
    source, target = sys.argv[1:3]
    values = dict(item.split("=", 1) for item in sys.argv[3:])
    missing = [name for name in PARAMETERS if name not in values]
    if missing:
        print(f"declare_parameters.py: no value for {', '.join(missing)}", file=sys.stderr)
        return 2

    text = open(source).read()
    header = re.search(r"^module\s+jk_cabac\s*\(", text, re.M)
    if not header:
        print(f"declare_parameters.py: no module jk_cabac in {source}", file=sys.stderr)
        return 1
    if re.search(r"^\s*parameter\b", text[header.end():text.index("endmodule", header.end())],
                 re.M):
        print("declare_parameters.py: jk_cabac already has parameters", file=sys.stderr)
        return 1
    ports_end = text.index(");", header.end()) + 2

    declarations = ",\n".join(f"  parameter {name} = {values[name]}" for name in PARAMETERS)
    condition = " || ".join(f"{name} != {values[name]}" for name in PARAMETERS)
    expected = ", ".join(f"{name} {values[name]}" for name in PARAMETERS)
    check = (f"\n  initial begin\n"
             f"    if ({condition}) begin\n"
             f"      $fatal(1, \"the netlist is the build with {expected}\");\n"
             f"    end\n"
             f"  end\n")
    text = (text[:header.start()] + f"module jk_cabac #(\n{declarations}\n) ("
            + text[header.end():ports_end] + check + text[ports_end:])
    with open(target, "w") as handle:
        handle.write(text)
    print(f"declare_parameters.py: jk_cabac of {source} declares {expected}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
