#!/usr/bin/env python3
"""make coverage: RTL line, branch and toggle coverage, the toggle of every unit's ports, the
state machines' states and transitions and the test plan's cover points (Python 3, standard
library only).

Reads the coverage database of the last make test (build/test/coverage.dat, merged by
verilator_coverage from every run of a test built with --coverage-line, --coverage-toggle or
--coverage-user, and the list of those runs, build/test/coverage.runs). A missing database or
run list, a database without a line or a toggle point of rtl/, an unreadable record and an
exclusion that matches nothing are failures, never a zero.

Code points: the records of type "line" (Verilator's line coverage: one point per block of
statements), "branch" (one point per if/else arm, case item and ?: arm) and "toggle" (one point
per bit and direction, 0->1 and 1->0, of every signal: Verilator's --coverage-toggle) whose file
is under rtl/. A point is named by its source location (file, line, column, type and arm, or
for a toggle the signal's bit and direction): the instances of a module and the builds
(top-level and unit testbenches, every configuration in the database) are combined, and a point
counts as hit when any instance in any build hit it. A point that only one configuration
elaborates exists only when that configuration ran.
Figures: per unit (the folder under rtl/) and in all, lines, branches and toggles separately,
hit over points left after the exclusions. The requirements' 90% (FLOOR) is the figure of the
RTL in all that fails the stage for lines, branches and toggles; the project's goal, 95%
(GOAL), flags a figure "below goal" without failing. Ports: the toggle points of the signals
declared on an input, output or inout line (one port a line, the coding standard) of every
module of a unit's folder; each unit's figure must reach 95% (PORT_TARGET), else the stage
fails (item "ports.<unit>").

Cover points: every bin of every coverpoint and cross declared in dv/coverage/*.svh and
dv/coverage/fsm/*.sv (the test plan's cover points, and the state and transition bins of every
state machine of the design, cg_fsm_*) must be in the database and hit; a bin is combined over
builds and instances like a code point. A declared coverpoint or cross with no bin in the
database fails. The state machines are also summed per covergroup (states and transitions
hit).

Exclusions: dv/coverage/exclusions.txt, one a line, "<kind> | <path glob> | <selector> |
<reason>", optionally followed by "| only <config>":
  code | <rtl file glob> | ifndef <MACRO>   the points between `ifndef <MACRO> and its `else or
                                            `endif (nesting followed);
  code | <rtl file glob> | function <name>  the points from "function ... <name>(" to its
                                            endfunction;
  code | <rtl file glob> | text <regex>     the points whose first line's text matches (for a
                                            toggle point, its declaration's line);
  code | <rtl file glob> | toggle <regex>   the toggle points whose signal name (without bit
                                            and direction) matches the regular expression whole;
  bin  | <svh file glob> | <regex>          the bins whose name <covergroup>.<point>.<bin>
                                            matches the regular expression whole.
"only <config>" applies the exclusion only to a database whose every run is of that
configuration (or of none): what that configuration cannot reach must still be hit when the
other one ran. Every exclusion needs a reason, and one that applies must match a point (the
count printed per exclusion is of the points it matches; two may match the same point).

Known misses: README.md, section "## Known issues", lines "- coverage lines: <reason>",
"- coverage branches: <reason>", "- coverage toggles: <reason>", "- coverage ports.<unit>:
<reason>" and "- coverage <covergroup>.<point>: <reason>". A miss so listed is printed as XFAIL
and does not fail the stage; a listed item that is met is printed XPASS (the line can go).
Every figure and every missed bin is printed whatever is listed.

Output: the runs and builds read, a table per unit, the figures in all, the state machines, the
missed bins, with --holes N the N largest uncovered areas per unit (runs of uncovered line and
branch points in one file, no more than 4 lines apart) and the N signals with the most
untoggled points per unit (ports first), and last "coverage: PASS" or "coverage: FAIL (...)".
Exit status 0 only on PASS. With --annotate DIR, verilator_coverage --annotate writes the
annotated sources.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

FLOOR = 90.0  # the requirements' figure for lines, branches and toggles: below it, FAIL
GOAL = 95.0  # the project's goal for the same figures: below it, flagged only
PORT_TARGET = 95.0  # toggle of the ports of every unit: below it, FAIL
KINDS = ("line", "branch", "toggle")
PORT_RE = re.compile(r"^\s*(input|output|inout)\b")
TOGGLE_RE = re.compile(r"^(.*?)((?:\[\d+\])*):(0->1|1->0)$")
RECORD_RE = re.compile(r"^C '(.*)' (\d+)$")
KNOWN_RE = re.compile(r"^- coverage ([A-Za-z0-9_.]+): (\S.*)$")
DECL_GROUP_RE = re.compile(r"^\s*covergroup\s+([A-Za-z_][A-Za-z0-9_]*)")
DECL_POINT_RE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s*:\s*(coverpoint|cross)\b")
AREA_GAP = 4  # uncovered points at most this many lines apart form one area


class Error(Exception):
    pass


def read_db(path):
    """Return a list of (fields dict, count) from a verilator_coverage data file."""
    if not os.path.isfile(path):
        raise Error(f"no coverage database {path}: run make test first")
    records = []
    with open(path, encoding="utf-8", errors="replace") as f:
        for lineno, raw in enumerate(f, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            m = RECORD_RE.match(line)
            if not m:
                raise Error(f"{path}:{lineno}: cannot read the record '{line[:80]}'")
            fields = {}
            for item in m.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            records.append((fields, int(m.group(2))))
    return records


def read_exclusions(path):
    if not os.path.isfile(path):
        raise Error(f"exclusion file {path} not found")
    entries = []
    with open(path, encoding="utf-8") as f:
        for lineno, raw in enumerate(f, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [p.strip() for p in line.split(" | ")]
            only = None
            if len(parts) == 5 and re.match(r"^only (tensor|bringup)$", parts[4]):
                only = parts.pop().split()[1]
            if len(parts) != 4 or parts[0] not in ("code", "bin") or not all(parts):
                raise Error(f"{path}:{lineno}: expected '<code|bin> | <path glob> | <selector> "
                            "| <reason> [| only <config>]'")
            kind, glob, selector, reason = parts
            if kind == "code" and not re.match(
                    r"^((ifndef|function) [A-Za-z_][A-Za-z0-9_]*|(text|toggle) .+)$", selector):
                raise Error(f"{path}:{lineno}: a code selector is 'ifndef <MACRO>', "
                            "'function <name>', 'text <regex>' or 'toggle <regex>'")
            entries.append({"kind": kind, "glob": glob, "selector": selector, "only": only,
                            "reason": reason, "where": f"{path}:{lineno}", "removed": 0})
    return entries


def ifndef_lines(text_lines, macro):
    """Line numbers (1-based) inside the first branch of every `ifndef <macro>."""
    inside, depth, lines = False, 0, set()
    for n, line in enumerate(text_lines, 1):
        s = line.strip()
        if not inside:
            inside, depth = bool(re.match(rf"^`ifndef\s+{macro}\b", s)), 0
            continue
        if re.match(r"^`(ifdef|ifndef)\b", s):
            depth += 1
        elif re.match(r"^`(else|elsif|endif)\b", s) and depth == 0:
            inside = False
            continue
        elif re.match(r"^`endif\b", s):
            depth -= 1
        lines.add(n)
    return lines


def function_lines(text_lines, name):
    """Line numbers (1-based) from the declaration of function <name> to its endfunction."""
    inside, lines = False, set()
    for n, line in enumerate(text_lines, 1):
        if not inside and re.match(rf"^\s*function\b.*\b{name}\s*\(", line):
            inside = True
        if inside:
            lines.add(n)
            if re.match(r"^\s*endfunction\b", line):
                inside = False
    return lines


def read_known(path):
    if not os.path.isfile(path):
        raise Error(f"{path} not found (its '## Known issues' section lists known misses)")
    known, in_section = {}, False
    with open(path, encoding="utf-8") as f:
        for lineno, raw in enumerate(f, 1):
            line = raw.rstrip()
            if re.match(r"^#{1,2} ", line):
                in_section = line == "## Known issues"
                continue
            if in_section and line.startswith("- coverage"):
                m = KNOWN_RE.match(line)
                if not m:
                    raise Error(f"{path}:{lineno}: cannot read the known issue '{line[:80]}' "
                                "(form: '- coverage lines|branches|<group>.<point>: <reason>')")
                known[m.group(1)] = m.group(2)
    return known


def declared_points(cover_dir):
    """{(file, covergroup, point)} declared in cover_dir/*.svh and cover_dir/fsm/*.sv."""
    decl = set()
    files = sorted(os.path.join(cover_dir, f) for f in os.listdir(cover_dir) if f.endswith(".svh"))
    fsm_dir = os.path.join(cover_dir, "fsm")
    fsm_files = sorted(os.path.join(fsm_dir, f) for f in os.listdir(fsm_dir)
                       if f.endswith(".sv")) if os.path.isdir(fsm_dir) else []
    if not files:
        raise Error(f"no covergroup file in {cover_dir}")
    if not fsm_files:
        raise Error(f"no state machine coverage module in {fsm_dir}")
    for path in files + fsm_files:
        group = None
        with open(path, encoding="utf-8") as f:
            for line in f:
                code = line.split("//")[0]
                m = DECL_GROUP_RE.match(code)
                if m:
                    group = m.group(1)
                    continue
                if re.match(r"^\s*endgroup\b", code):
                    group = None
                    continue
                m = DECL_POINT_RE.match(code)
                if m and group:
                    decl.add((path, group, m.group(1)))
    return decl


def pct(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--db", default="build/test/coverage.dat")
    ap.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    ap.add_argument("--cover-dir", default="dv/coverage")
    ap.add_argument("--readme", default="README.md")
    ap.add_argument("--holes", type=int, default=0, help="largest uncovered areas per unit")
    ap.add_argument("--annotate", default="", help="folder for verilator_coverage --annotate")
    args = ap.parse_args()
    os.chdir(root)
    try:
        return report(args)
    except Error as e:
        print(f"ERROR: {e}")
        print("coverage: FAIL (the check could not run)")
        return 1


def source(sources, path):
    if path not in sources:
        with open(path, encoding="utf-8", errors="replace") as f:
            sources[path] = f.read().splitlines()
    return sources[path]


def report(args):
    records = read_db(args.db)
    runs_path = os.path.join(os.path.dirname(args.db), "coverage.runs")
    if not os.path.isfile(runs_path):
        raise Error(f"no run list {runs_path} beside the database")
    with open(runs_path, encoding="utf-8") as f:
        runs = [r.strip() for r in f if r.strip()]
    builds = sorted({r.rsplit(".", 1)[0] for r in runs})
    configs = sorted({b.rsplit(".", 1)[1] for b in builds})
    print(f"database: {args.db}, {len(runs)} runs of {len(builds)} tests, configurations "
          f"{', '.join(configs)}")
    exclusions = read_exclusions(args.exclusions)
    known = read_known(args.readme)

    # Combine the code points by source location (a toggle point by its signal bit and
    # direction), the bins by name.
    code, bins, sources = {}, {}, {}
    for fields, count in records:
        kind, path = fields.get("t"), fields.get("f", "")
        if kind in KINDS and path.startswith("rtl/"):
            key = (path, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o"))
            code[key] = code.get(key, 0) + count
        elif kind == "covergroup":
            hier = fields.get("h", "").split(".")
            if len(hier) != 3:
                raise Error(f"cannot name the bin of the record '{fields.get('h')}'")
            group = re.sub(r"^__vlAnonCG_", "", hier[0])
            key = (path, group, hier[1], hier[2])
            bins[key] = bins.get(key, 0) + count
    for kind, flag in (("line", "--coverage-line"), ("toggle", "--coverage-toggle")):
        if not any(k[3] == kind for k in code):
            raise Error(f"{args.db} has no {kind} point of rtl/: no build had {flag}")

    # Toggle points: the signal name and whether it is a port.
    signal, is_port = {}, {}
    for k in code:
        if k[3] != "toggle":
            continue
        m = TOGGLE_RE.match(k[4] or "")
        if not m:
            raise Error(f"cannot read the toggle point '{k[4]}' of {k[0]}:{k[1]}")
        signal[k] = m.group(1)
        text = source(sources, k[0])
        is_port[k] = 0 < k[1] <= len(text) and bool(PORT_RE.match(text[k[1] - 1]))

    # Exclusions.
    excluded = set()
    for e in exclusions:
        if e["only"] and any(c not in (e["only"], "any") for c in configs):
            e["removed"] = None  # not applied: another configuration ran
            continue
        if e["kind"] == "code":
            sel = e["selector"]
            for path in sorted({k[0] for k in code if fnmatch.fnmatch(k[0], e["glob"])}):
                if sel.startswith("toggle "):
                    rx = re.compile(sel[7:])
                    match = [k for k in code if k[0] == path and k[3] == "toggle"
                             and rx.fullmatch(signal[k])]
                else:
                    text = source(sources, path)
                    if sel.startswith("ifndef "):
                        lines = ifndef_lines(text, sel.split()[1])
                    elif sel.startswith("function "):
                        lines = function_lines(text, sel.split()[1])
                    else:
                        rx = re.compile(sel[5:])
                        lines = {n for n, t in enumerate(text, 1) if rx.search(t)}
                    match = [k for k in code if k[0] == path and k[1] in lines]
                excluded.update(match)
                e["removed"] += len(match)
        else:
            rx = re.compile(e["selector"])
            for k in bins:
                if fnmatch.fnmatch(k[0], e["glob"]) and rx.fullmatch(".".join(k[1:])):
                    excluded.add(k)
                    e["removed"] += 1
    stale = [e for e in exclusions if e["removed"] == 0]

    # Code figures per unit; "port" is the toggle of the ports.
    figures = KINDS + ("port",)
    units = {}
    for k, count in code.items():
        if k in excluded:
            continue
        unit = k[0].split("/")[1] if k[0].count("/") >= 2 else "rtl"
        u = units.setdefault(unit, {**{t: [0, 0] for t in figures}, "holes": [], "untoggled": {}})
        kinds = (k[3], "port") if k[3] == "toggle" and is_port[k] else (k[3],)
        for t in kinds:
            u[t][1] += 1
            u[t][0] += 1 if count else 0
        if count:
            continue
        if k[3] == "toggle":
            sig = (k[0], signal[k], is_port[k])
            u["untoggled"][sig] = u["untoggled"].get(sig, 0) + 1
        else:
            u["holes"].append(k)
    total = {t: [0, 0] for t in figures}
    header = ("lines", "branches", "toggles", "ports (toggle)")
    print(f"{'unit':<16} " + " ".join(f"{h:>22}" for h in header))
    for unit in sorted(units):
        u = units[unit]
        cols = []
        for t in figures:
            total[t][0] += u[t][0]
            total[t][1] += u[t][1]
            if u[t][1] == 0:
                cols.append(f"{'no point':>22}")
                continue
            bar = PORT_TARGET if t == "port" else GOAL
            flag = " below" if pct(*u[t]) < bar else "      "
            cols.append(f"{u[t][0]:>6}/{u[t][1]:<6} {pct(*u[t]):5.1f}%{flag}")
        print(f"{unit:<16} " + " ".join(cols))
    print(f"(below: a unit under the goal {GOAL:.0f}% for lines, branches and toggles, under "
          f"{PORT_TARGET:.0f}% for its ports)")
    print(f"excluded: {len(excluded & set(code))} code points, "
          f"{len(excluded & set(bins))} bins ({args.exclusions})")
    for e in exclusions:
        removed = "-" if e["removed"] is None else e["removed"]
        only = f" (only {e['only']})" if e["only"] else ""
        print(f"  {removed:>5}  {e['kind']} {e['glob']} {e['selector']}{only}")

    failures, xfails, xpasses = [], [], []

    def judge(item, missed, text):
        if missed and item in known:
            xfails.append(f"XFAIL coverage {item}: {text} (known issue: {known[item]})")
        elif missed:
            failures.append(f"FAIL coverage {item}: {text}")
        elif item in known:
            xpasses.append(f"XPASS coverage {item}: {text}, listed in Known issues: the line "
                           "can go")

    for t, name in (("line", "lines"), ("branch", "branches"), ("toggle", "toggles")):
        figure = pct(*total[t])
        goal = "" if figure >= GOAL else f", below the goal {GOAL:.0f}%"
        text = (f"{figure:.1f}% ({total[t][0]}/{total[t][1]}) against the floor "
                f"{FLOOR:.0f}%{goal}")
        print(f"RTL {name}: {text}")
        judge(name, figure < FLOOR, text)
    for unit in sorted(units):
        u = units[unit]["port"]
        if u[1] == 0:
            continue
        text = (f"{pct(*u):.1f}% ({u[0]}/{u[1]}) of the port toggle points against "
                f"{PORT_TARGET:.0f}%")
        judge(f"ports.{unit}", pct(*u) < PORT_TARGET, text)

    # Cover points.
    decl = declared_points(args.cover_dir)
    seen = {(k[0], k[1], k[2]) for k in bins}
    missing_points = sorted(d for d in decl if d not in seen)
    nbins = sum(1 for k in bins if k not in excluded)
    nhit = sum(1 for k, c in bins.items() if k not in excluded and c)
    print(f"cover points: {len(decl)} coverpoints and crosses in {args.cover_dir}, "
          f"{nhit}/{nbins} bins hit")
    fsm = {}
    for k, c in bins.items():
        if k[1].startswith("cg_fsm_") and k not in excluded and k[2] in ("cp_state", "cp_arc"):
            f = fsm.setdefault(k[1], {"cp_state": [0, 0], "cp_arc": [0, 0]})
            f[k[2]][1] += 1
            f[k[2]][0] += 1 if c else 0
    fsm_groups = sorted({d[1] for d in decl if d[1].startswith("cg_fsm_")})
    print(f"state machines: {len(fsm_groups)} (states and transitions hit, dv/coverage/fsm)")
    for g in fsm_groups:
        f = fsm.get(g, {"cp_state": [0, 0], "cp_arc": [0, 0]})
        print(f"  {g[7:]:<16} states {f['cp_state'][0]:>2}/{f['cp_state'][1]:<2} "
              f"transitions {f['cp_arc'][0]:>2}/{f['cp_arc'][1]:<2}")
    missed = {}
    for k, c in sorted(bins.items()):
        if k not in excluded and not c:
            missed.setdefault(f"{k[1]}.{k[2]}", []).append(k[3])
    for path, group, point in missing_points:
        missed.setdefault(f"{group}.{point}", []).append("(no bin in the database)")
    plain = ("lines", "branches", "toggles")
    for item in sorted(set(missed) | {k for k in known
                                      if k not in plain and not k.startswith("ports.")}):
        text = (f"bins missed: {', '.join(missed[item])}" if item in missed else "every bin hit")
        judge(item, item in missed, text)

    if args.holes:
        for unit in sorted(units):
            areas = []
            for k in sorted(units[unit]["holes"]):
                if areas and areas[-1][0] == k[0] and k[1] - areas[-1][2] <= AREA_GAP:
                    areas[-1][2] = k[1]
                    areas[-1][3] += 1
                else:
                    areas.append([k[0], k[1], k[1], 1])
            areas.sort(key=lambda a: (-a[3], a[0], a[1]))
            print(f"holes of {unit} (uncovered line and branch points, file:lines):")
            for path, first, last, n in areas[:args.holes]:
                print(f"  {n:>4}  {path}:{first}" + (f"-{last}" if last != first else ""))
            sigs = sorted(units[unit]["untoggled"].items(),
                          key=lambda s: (not s[0][2], -s[1], s[0][0], s[0][1]))
            print(f"untoggled signals of {unit} (points, file: signal; ports first):")
            for (path, name, port), n in sigs[:args.holes]:
                print(f"  {n:>4}  {path}: {name}" + (" (port)" if port else ""))

    if args.annotate:
        os.makedirs(args.annotate, exist_ok=True)
        ann = subprocess.run(["verilator_coverage", "--annotate", args.annotate, args.db],
                             capture_output=True, text=True, stdin=subprocess.DEVNULL)
        if ann.returncode != 0:
            failures.append(f"FAIL verilator_coverage --annotate: {ann.stderr.strip()[:200]}")
        else:
            print(f"annotated sources: {args.annotate}")

    for e in stale:
        failures.append(f"FAIL exclusion {e['where']} removes no point: {e['glob']} "
                        f"{e['selector']}")
    for line in xpasses + xfails + failures:
        print(line)
    if failures:
        print(f"coverage: FAIL ({len(failures)} unmet, {len(xfails)} known)")
        return 1
    print("coverage: PASS" + (f" ({len(xfails)} known misses, listed in Known issues)"
                              if xfails else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
