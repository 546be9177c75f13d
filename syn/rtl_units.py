#!/usr/bin/env python3
"""Print the units of the top level, one per line, in the order of the RTL.

A unit is an instance u_<unit> of module vg_<unit> in rtl/top/vg_tsn_mac.v (comments removed);
make synth keeps each one's hierarchy and make pnr lays each one out as a block. Usage:
syn/rtl_units.py [repository root]. Exits non-zero if the file cannot be read or holds no unit.
"""
import re
import sys

ROOT = sys.argv[1] if len(sys.argv) > 1 else "."
# vg_<unit>, an optional parameter list #( ... ) with one level of nested parentheses, u_<unit> (
INSTANCE = re.compile(r"\bvg_(\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*u_(\w+)\s*\(")


def main():
    try:
        with open(ROOT + "/rtl/top/vg_tsn_mac.v", encoding="ascii") as f:
            text = f.read()
    except OSError as e:
        print("FAIL rtl_units: %s" % e)
        return 1
    text = re.sub(r"/\*.*?\*/", "", re.sub(r"//[^\n]*", "", text), flags=re.S)
    units = [m.group(1) for m in INSTANCE.finditer(text) if m.group(1) == m.group(2)]
    if not units:
        print("FAIL rtl_units: no unit instance u_<unit> of vg_<unit> in rtl/top/vg_tsn_mac.v")
        return 1
    print("\n".join(units))
    return 0


if __name__ == "__main__":
    sys.exit(main())
