#!/usr/bin/env python3
"""Writes the mutant of one mutant row as a module renamed with a _gate suffix.

When the output file is named after an enclosing module instead, that module
is written too, renamed with a _gate suffix and instantiating the mutant.
"""
import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from table import ROOT, TABLE, load, mutate  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row")
    parser.add_argument("out")
    args = parser.parse_args()
    row = next((r for r in load(TABLE) if r["id"] == args.row), None)
    if row is None:
        sys.exit("no row %s" % args.row)
    text = (ROOT / row["file"]).read_text().splitlines()

    # Take the matching line nearest the drawn one, as the mutant runner does
    number = mutate(text, row)
    if number is None:
        sys.exit("the old text of %s is gone" % args.row)

    # Rename the module
    module = Path(row["file"]).stem
    source = "\n".join(text) + "\n"
    source, count = re.subn(r"^module\s+%s\b" % module, "module %s_gate" % module, source, flags=re.M)
    if count != 1:
        sys.exit("module %s not found in %s" % (module, row["file"]))

    # Wrap the mutant in its enclosing module when the output names one
    parent = Path(args.out).stem[:-len("_gate")]
    if parent != module:
        found = sorted((ROOT / "rtl").glob("*/%s.v" % parent))
        if len(found) != 1:
            sys.exit("module %s not found under rtl" % parent)
        wrapper = found[0].read_text()
        wrapper, count = re.subn(r"^module\s+%s\b" % parent, "module %s_gate" % parent, wrapper, flags=re.M)
        if count != 1:
            sys.exit("module %s not found in %s" % (parent, found[0]))
        wrapper, count = re.subn(r"^(\s*)%s(\s*[#A-Za-z_])" % module, r"\g<1>%s_gate\g<2>" % module, wrapper,
                                 flags=re.M)
        if count == 0:
            sys.exit("%s does not instantiate %s" % (parent, module))
        source += wrapper
    Path(args.out).write_text(source)
    print("%s: %s line %d mutated into %s" % (args.row, row["file"], number + 1, args.out))


if __name__ == "__main__":
    main()
