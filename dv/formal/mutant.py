#!/usr/bin/env python3
"""Write a copy of one design file with one deliberate test bug, for an equivalence proof.

Usage: mutant.py <spec> <output>, run in the folder that holds the source file named by the
spec (the proof's work folder, never rtl/). The spec has the lines
    source: <file name>
    module: <module name>
    old: <text of the line before the change>
    new: <the same text after the change>
and '#' comment lines. The old text must occur in exactly one line of the source; that line
gets the new text in its place and the module is renamed <module>_mutant, so that the copy and
the design can stand side by side in one proof. Exit status 1 when the old text is missing or
ambiguous, the module is not found, or the copy would equal the source.
"""

import sys


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: mutant.py <spec> <output>")
    spec = {}
    with open(sys.argv[1], encoding="utf-8") as f:
        for line in f:
            if line.startswith("#") or not line.strip():
                continue
            key, sep, value = line.rstrip("\n").partition(": ")
            if not sep or key not in ("source", "module", "old", "new"):
                sys.exit(f"mutant.py: bad spec line: {line.rstrip()}")
            spec[key] = value
    if len(spec) != 4:
        sys.exit("mutant.py: the spec needs source, module, old and new")
    with open(spec["source"], encoding="utf-8") as f:
        lines = f.readlines()
    hits = [i for i, line in enumerate(lines) if spec["old"] in line]
    if len(hits) != 1:
        sys.exit(f"mutant.py: the old text is in {len(hits)} lines of {spec['source']}, not 1")
    lines[hits[0]] = lines[hits[0]].replace(spec["old"], spec["new"])
    header = f"module {spec['module']} "
    mods = [i for i, line in enumerate(lines) if line.startswith(header)]
    if len(mods) != 1:
        sys.exit(f"mutant.py: module {spec['module']} not found once in {spec['source']}")
    lines[mods[0]] = lines[mods[0]].replace(header, f"module {spec['module']}_mutant ", 1)
    if spec["old"] == spec["new"]:
        sys.exit("mutant.py: the new text equals the old text")
    with open(sys.argv[2], "w", encoding="utf-8") as f:
        f.writelines(lines)
    print(f"mutant.py: {spec['source']} line {hits[0] + 1}: {spec['old']!r} -> {spec['new']!r}")


if __name__ == "__main__":
    main()
