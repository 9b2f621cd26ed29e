#!/usr/bin/env python3
"""Drops the parameter overrides from the instances of black-boxed modules in a flow netlist.

Yosys writes a black box instance with every parameter of the module, localparams included,
and OpenSTA's Verilog reader stops at a parameterized instance. The linked netlist of the box
comes from the module's own run at its default parameters, so the instances must use those
defaults (fm_est_rls takes the lane's default RowsW). The file is rewritten only when an
instance changed."""
import argparse
import os
import re
import sys
import tempfile


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    opening = re.compile(r"^  (%s) #\($" % "|".join(re.escape(m) for m in args.modules))
    override = re.compile(r"^    \.\w+\([^()]*\),?$")
    closing = re.compile(r"^  \) (\S+)  \($")

    changed = 0
    directory = os.path.dirname(os.path.abspath(args.netlist))
    with open(args.netlist) as source, tempfile.NamedTemporaryFile(
            "w", dir=directory, delete=False) as target:
        lines = iter(source)
        for line in lines:
            match = opening.match(line.rstrip("\n"))
            if not match:
                target.write(line)
                continue
            for inner in lines:
                text = inner.rstrip("\n")
                end = closing.match(text)
                if end:
                    target.write(f"  {match.group(1)} {end.group(1)}  (\n")
                    changed += 1
                    break
                if not override.match(text):
                    print(f"unbox_params: unexpected line in the overrides of {match.group(1)}: "
                          f"{text[:120]}", file=sys.stderr)
                    os.unlink(target.name)
                    return 1
            else:
                print(f"unbox_params: instance of {match.group(1)} never closed", file=sys.stderr)
                os.unlink(target.name)
                return 1
    if changed:
        os.replace(target.name, args.netlist)
    else:
        os.unlink(target.name)
    print(f"unbox_params: {changed} instances of {' '.join(args.modules)} unparameterized")
    return 0


if __name__ == "__main__":
    sys.exit(main())
