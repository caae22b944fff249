#!/usr/bin/env python3
"""make mutants: each deliberate test bug of dv/mutants/mutants.tsv on a copy, against its test.

Usage: run_mutants.py [--table T] [--build-dir D] [--jobs N] [--ids m01,m02] [--timeout S]
Run from the repository root (Python 3, standard library only).

For each row (the table's header describes the columns), the repository's rtl/, dv/, lint/, sw/
and README.md are copied into <build dir>/<id>/ (default build/mutants), the old text, which
must occur in exactly one line of the file, is replaced there by the new text, and
dv/run_tests.py of the copy runs the row's test in the row's configuration and seeds, with its
own build folder inside the copy, built without coverage points (--no-coverage: no check reads
them). rtl/ of the repository is never written.

Result per row:
  KILLED      a run of the test failed by its own checks (an assertion, a model mismatch, a FAIL
              line, the testbench's cycle watchdog, a non-zero exit);
  SURVIVED    every run passed;
  ERROR       the old text is missing or not unique, the new text equals the old, the build
              failed, a run hit the runner's wall-clock limit or crashed on a signal (and no run
              failed by a check), or run_tests.py printed no result for a run.
A row whose result column says "equivalent: <proof file>" or "waived: <reason>" is reported
EQUIVALENT or WAIVED when it survives; EQUIVALENT needs the proof's result from the last make
formal (--formal-dir, default build/formal): an .eqy proof's log <job>.log ending in
"DONE (PASS", an .sby proof's status files all PASS; a missing or failed result is an ERROR.
A row that is killed instead is reported KILLED. Rows run in parallel on the CPU budget: --jobs slots in all (default nproc),
--slots-per-row per row (default 2). Where ccache is installed, the C++ compilations go through
it, with its cache in the build folder, and each model is split into OUTPUT_GROUPS files, so
that what the copies share is compiled once: the first row of each testbench and configuration
runs first (the tensor-array and top-level ones before the others), and the other rows of that
testbench start once it has ended, with the cache filled. Prints one line per row in table
order and last "N killed, M survived, K errors"; the exit status is non-zero on any survivor
that is not proved equivalent or waived and on any error.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

COLUMNS = ["id", "file", "old", "new", "test", "config", "seeds", "result"]
CONFIG_ARG = {"bringup": "bringup", "tensor": "tensor", "any": "all"}
COPIED = ["rtl", "dv", "lint", "sw", "README.md"]
# With a compiler cache, the model's C++ is grouped into this many files, so that the one
# module a copy changes lands in few of them and the rest are found in the cache.
OUTPUT_GROUPS = 16
RUN_RE = re.compile(r"^(PASS|FAIL|XFAIL|XPASS) (\S+?)(?:: (.*))?$")


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as f:
        for lineno, raw in enumerate(f, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) == len(COLUMNS) - 1:
                fields.append("")
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}:{lineno}: expected {len(COLUMNS)} tab-separated columns")
            row = dict(zip(COLUMNS, fields))
            if fields[0] == "id":
                continue  # the column names
            if row["config"] not in CONFIG_ARG or not re.match(r"^\d+(-\d+)?$", row["seeds"]):
                sys.exit(f"{path}:{lineno}: bad configuration or seeds")
            rows.append(row)
    ids = [r["id"] for r in rows]
    if len(set(ids)) != len(ids):
        sys.exit(f"{path}: an id is used twice")
    return rows


def read_builds(path):
    """Map each test of the test list to its build: (top module, file list, other arguments)."""
    builds = {}
    with open(path, encoding="utf-8") as f:
        for raw in f:
            fields = raw.split("#", 1)[0].split()
            if len(fields) >= 5:
                extra = tuple(a for a in fields[5:] if not a.startswith("+") or
                              a.startswith(("+define+", "+incdir+")))
                builds[fields[0]] = (fields[1], fields[4], extra)
    return builds


def leaders_and_followers(rows, builds):
    """The first row of each testbench and configuration (its leader), the tensor-array and
    top-level ones first as they take longest, and for each leader's id the other rows of its
    testbench, which start once the leader has ended and find the C++ they share with it in the
    cache."""
    leaders, followers, by_key = [], {}, {}
    for r in rows:
        key = (builds.get(r["test"], (r["test"],)), r["config"])
        if key in by_key:
            followers[by_key[key]].append(r)
        else:
            by_key[key] = r["id"]
            followers[r["id"]] = []
            leaders.append(r)
    leaders.sort(key=lambda r: (r["config"] != "tensor",
                                builds.get(r["test"], ("",))[0] != "tb_aia_top"))
    return leaders, followers


def apply(row, root, work):
    """Copy the repository into work and apply the row's change; return an error or None."""
    src = os.path.join(root, row["file"])
    if not os.path.isfile(src):
        return f"{row['file']} not found"
    with open(src, encoding="utf-8") as f:
        lines = f.readlines()
    hits = [i for i, line in enumerate(lines) if row["old"] in line]
    if len(hits) != 1:
        return f"the old text is in {len(hits)} lines of {row['file']}, not 1"
    if row["old"] == row["new"]:
        return "the new text equals the old text"
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for name in COPIED:
        path = os.path.join(root, name)
        if os.path.isdir(path):
            shutil.copytree(path, os.path.join(work, name))
        else:
            shutil.copy2(path, os.path.join(work, name))
    lines[hits[0]] = lines[hits[0]].replace(row["old"], row["new"])
    with open(os.path.join(work, row["file"]), "w", encoding="utf-8") as f:
        f.writelines(lines)
    return None


def run_row(row, root, build_dir, timeout, slots):
    """Return (status, seconds, detail, log path)."""
    start = time.monotonic()
    work = os.path.join(build_dir, row["id"])
    error = apply(row, root, work)
    if error:
        return "ERROR", time.monotonic() - start, error, None
    seeds = row["seeds"] if "-" in row["seeds"] else f"{row['seeds']}-{row['seeds']}"
    cmd = [sys.executable, "dv/run_tests.py", "--config", CONFIG_ARG[row["config"]],
           "--tests", row["test"], "--seeds", seeds, "--jobs", str(slots),
           "--timeout", str(timeout), "--build-dir", "build/test", "--no-coverage"]
    if "OBJCACHE" in os.environ:
        cmd += ["--output-groups", str(OUTPUT_GROUPS)]
    log = os.path.join(work, "mutant.log")
    with open(log, "w", encoding="utf-8") as f:
        proc = subprocess.run(cmd, cwd=work, stdout=f, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL)
    secs = time.monotonic() - start
    with open(log, encoding="utf-8", errors="replace") as f:
        out = f.read().splitlines()
    first, last = seeds.split("-")
    expected = int(last) - int(first) + 1
    killed, errors, passed = [], [], 0
    for line in out:
        m = RUN_RE.match(line)
        if not m:
            continue
        reason = m.group(3) or ""
        if m.group(1) in ("PASS", "XPASS"):
            passed += 1
        elif reason.startswith(("build ", "timed out", "killed by signal", "run crashed")):
            errors.append(f"{m.group(2)}: {reason}")
        else:
            killed.append(f"{m.group(2)}: {reason}")
    if killed:
        return "KILLED", secs, killed[0][:150], log
    if errors:
        return "ERROR", secs, errors[0][:150], log
    if passed != expected:
        return "ERROR", secs, (f"{passed} of {expected} runs reported (run_tests.py exit "
                               f"status {proc.returncode})"), log
    return "SURVIVED", secs, f"{passed} runs passed", log


def proof_result(proof, formal_dir):
    """PASS when make formal's output in formal_dir holds a passing result of the proof file
    proof (dv/formal/<job>.eqy or .sby), else the reason it does not."""
    job, ext = os.path.splitext(os.path.basename(proof))
    if ext == ".eqy":
        log = os.path.join(formal_dir, f"{job}.log")
        try:
            with open(log, errors="replace") as f:
                text = f.read()
        except OSError:
            return f"no result ({log} is missing: run make formal first)"
        return "PASS" if "DONE (PASS" in text else f"not proved ({log} has no DONE (PASS)"
    if ext == ".sby":
        dirs = [d for d in os.listdir(formal_dir) if d == job or d.startswith(job + "_")] \
            if os.path.isdir(formal_dir) else []
        statuses = []
        for d in dirs:
            path = os.path.join(formal_dir, d, "status")
            if os.path.isfile(path):
                with open(path) as f:
                    statuses.append((d, (f.read().split() or ["?"])[0]))
        if not statuses:
            return f"no result in {formal_dir} (run make formal first)"
        bad = [f"{d} {st}" for d, st in statuses if st != "PASS"]
        return "PASS" if not bad else "not proved (" + ", ".join(bad) + ")"
    return f"unknown proof kind {proof}"


def main():
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--table", default=os.path.join(root, "dv", "mutants", "mutants.tsv"))
    ap.add_argument("--build-dir", default=os.path.join(root, "build", "mutants"))
    ap.add_argument("--jobs", type=int, default=0, help="CPU slots in all (default nproc)")
    ap.add_argument("--ids", default="", help="comma list of row ids (default: all)")
    ap.add_argument("--timeout", type=int, default=300, help="seconds per run (default 300)")
    ap.add_argument("--slots-per-row", type=int, default=2, help="CPU slots of a row (default 2)")
    ap.add_argument("--formal-dir", default=os.path.join(root, "build", "formal"),
                    help="make formal's output folder, where the proofs' results are read")
    args = ap.parse_args()
    rows = read_table(args.table)
    if args.ids:
        wanted = args.ids.split(",")
        unknown = [i for i in wanted if i not in {r["id"] for r in rows}]
        if unknown:
            print(f"ERROR: unknown row(s) {', '.join(unknown)}")
            print("0 killed, 0 survived, 1 errors")
            return 1
        rows = [r for r in rows if r["id"] in wanted]
    if not rows:
        print("ERROR: no row in the table")
        print("0 killed, 0 survived, 1 errors")
        return 1
    slots = args.jobs or len(os.sched_getaffinity(0))
    per_row = max(1, min(args.slots_per_row, slots))
    workers = max(1, slots // per_row)
    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    # Every copy differs from the design in one line, so most of the C++ that Verilator writes
    # is the same in every copy: compiled through ccache (where it is installed) it is compiled
    # once. The cache lives in the build folder; sources are named relative to each copy.
    cache = ""
    if "OBJCACHE" in os.environ:
        print("mutants: OBJCACHE is set in the environment; it is used as it is")
    elif shutil.which("ccache"):
        cache = os.path.join(build_dir, "ccache")
        os.environ.update({"OBJCACHE": "ccache", "CCACHE_DIR": cache, "CCACHE_BASEDIR": build_dir,
                           "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,"
                                                "include_file_ctime",
                           "CCACHE_NOHASHDIR": "1", "CCACHE_MAXSIZE": "20G"})
    print(f"mutants: {len(rows)} rows, {workers} at a time, {per_row} CPU slots each; "
          f"C++ compiler cache: {cache or 'none (ccache not found or OBJCACHE set)'}",
          flush=True)
    wall = time.monotonic()
    leaders, followers = leaders_and_followers(
        rows, read_builds(os.path.join(root, "dv", "tests.list")))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {}

        def submit(r):
            futures[r["id"]] = pool.submit(run_row, r, root, build_dir, args.timeout, per_row)

        def release(leader_id):
            for f in followers[leader_id]:
                submit(f)

        for r in leaders:
            submit(r)
            futures[r["id"]].add_done_callback(lambda _f, i=r["id"]: release(i))
        while len(futures) < len(rows) or not all(f.done() for f in list(futures.values())):
            time.sleep(1)
        counts = {"KILLED": 0, "SURVIVED": 0, "ERROR": 0, "EQUIVALENT": 0, "WAIVED": 0}
        bad = 0
        for r in rows:
            status, secs, detail, log = futures[r["id"]].result()
            result = r["result"].strip()
            if status == "SURVIVED" and result.startswith("equivalent: "):
                proof = result[len("equivalent: "):].strip()
                verdict = proof_result(proof, args.formal_dir)
                if verdict == "PASS":
                    status, detail = "EQUIVALENT", f"{detail}; proof {proof} passed in make formal"
                else:
                    status, detail = "ERROR", f"survived; proof {proof}: {verdict}"
            elif status == "SURVIVED" and result.startswith("waived: "):
                status, detail = "WAIVED", f"{detail}; {result}"
            counts[status] += 1
            bad += status in ("SURVIVED", "ERROR")
            where = f" (log {os.path.relpath(log, root)})" if log and status != "KILLED" else ""
            print(f"{status} {r['id']} {r['file']} {r['test']}.{r['config']} seeds "
                  f"{r['seeds']} ({secs:.0f} s): {detail}{where}", flush=True)
    print(f"mutants: {time.monotonic() - wall:.0f} s wall")
    survived = counts["SURVIVED"] + counts["EQUIVALENT"] + counts["WAIVED"]
    print(f"survivors: {counts['EQUIVALENT']} proved equivalent, {counts['WAIVED']} waived, "
          f"{counts['SURVIVED']} neither")
    print(f"{counts['KILLED']} killed, {survived} survived, {counts['ERROR']} errors")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
