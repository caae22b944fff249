#!/usr/bin/env python3
"""Test runner of `make test` (Python 3, standard library only).

Test list (dv/tests.list): one test per line, '#' starts a comment,

    <name> <top-module> <configs> <seeds> <filelist.f> [extra Verilator arguments...] [# comment]

  configs  tensor, bringup, tensor,bringup, or - for a test that does not depend on the
           configuration (it runs once, as configuration "any", whatever CONFIG is).
  seeds    comma-separated positive integers (Verilator takes seed 0 as "pick one at random").
  A -Wno-<rule> among the extra arguments needs its reason in a trailing '# ...' comment.
  An extra argument written <config>:<argument> (config tensor or bringup) is given at that
  configuration only, for example bringup:--coverage-line.
  An extra argument that starts with '+' and is not +define+ or +incdir+ is a run-time
  plusarg (for example +TEST=smoke), passed to every run of the test instead of Verilator;
  written <config>:<plusarg> (for example tensor:+shards=2) it is passed at that
  configuration only.
  Tests with the same top module, file list and Verilator arguments share one build.

Build: once per distinct (top, file list, Verilator arguments) and configuration, in
build/test/<first test's name>.<config>/, in two steps:
    verilator --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique
              --x-assign unique --top-module <top> -f <filelist.f>
              +define+ESK_DEFAULT_CFG=<constant>
    make -C <build folder> -f V<top>.mk OPT_FAST=-O1 OPT_SLOW=-O0
where <constant> is the configuration's esk_pkg constant (none for "any"). An extra argument
pair -MAKEFLAGS <VAR=value> of the test list goes to the make step, after the defaults
(so -MAKEFLAGS OPT_FAST=-O0 replaces -O1), as Verilator's own --build would pass it;
--output-groups <g> groups the model's C++ into g files (for builds that go through a compiler
cache). The make step is a client of the runner's job server (below), so the C++ compilations
of every build together never run more jobs than there are CPU slots. Paths are relative to
the repository root, where every tool runs. One time limit (--build-timeout) covers both steps.

Run: every seed, from the repository root, as
    build/test/<name>.<config>/sim +seed=<n> +verilator+rand+reset+2 +verilator+seed+<n>
with a time limit (--timeout, default 300 s); the output goes to run.<name>.<seed>.log beside it.

Scheduling: builds, runs and the builds' C++ compilations share one budget of CPU slots,
--jobs (default nproc; "nproc" below means that budget), held as the tokens of a GNU make job
server (a named pipe, <build dir>/jobserver.fifo, make 4.4 or later). A run takes one slot and
so does a build (its verilation, then the first job of its make step); each further
compilation job of a make step takes a slot from the same pool while it runs, so the machine
runs at most nproc jobs and their memory however many builds overlap. At most four builds
(nproc/2) run at a time, which leaves their make steps the other slots. The tensor-array builds
go first (they take longest), then the others, the build that most runs wait for first in each
group. Jobs start by rank, tensor-array builds, then the other builds, then runs: a job starts
only while no job of a higher rank may start and no make step of a higher rank runs, so that
a make step gets the slots that come free rather than the runs; a run starts while the
builds only verilate (and may then hold its slot for a while after a make step begins).
After a build was killed at its time limit (its make may have died holding slots), the pool is
refilled to nproc, less the slots in use, once no build is running.
Runs start as soon as their build is done: tensor-array runs first, each group longest first
by the seconds that an earlier runner in the same build folder recorded in build/test/times.txt
(list order without a record). Whatever the order of execution, results are reported in list
order.
A test whose extra arguments at a configuration include --coverage-user or --coverage-line
also gets there
    +verilator+coverage+file+<build folder>/coverage.<name>.<seed>.dat
and at the end every coverage file of the runs is merged by verilator_coverage into
build/test/coverage.dat (the coverage database, read by make coverage), and the runs merged
are listed, one "<name>.<config>.<seed>" a line, in build/test/coverage.runs; a merge that
fails, and a run of such a test that wrote no coverage file, are failures. --no-coverage drops
every --coverage* argument of the list (make mutants: no check of a run reads coverage, and the
bring-up top-level model is 20 MB of C++ without its coverage points against 53 MB with them).
A run passes only if it exits with status 0, prints a line that is exactly PASS, and prints no
line that starts with FAIL, %Error or %Fatal, also after a time stamp "[<time>] " as Verilator
prints assertion failures. A time-out is a failure. A build error is one
failure of that test and configuration, whose seeds then do not run.

Soak (make soak): --seeds <a>-<b> replaces the seeds of every selected test, --plusarg adds a
run-time plusarg to every run, and --soak sums, over the runs of each test and configuration,
the last "SCOREBOARD checks: ..." line each run printed (the scoreboard's counts of comparisons
against the reference model, and its mismatches), then prints
    SOAK <name>.<config>: <runs> runs, <checked> checked transactions, <mismatches> mismatches
and, last before the count line, the totals. A run without a SCOREBOARD line is a failure.

Known issues: README.md, section "## Known issues", lines "- test <name>[.<config>]: <reason>"
(without .<config> the line covers every configuration). A failure of a listed test is
reported XFAIL and does not make the runner fail; a listed run that passes is reported XPASS
and counts as passed, and when every run under a line passed the runner says that the line can
go. Other lines of the section (targets, features) are not read here.

Output, in list order: one line per build, "BUILD <name>.<config> (<seconds> s)"; one
line per run, "PASS|FAIL|XFAIL|XPASS <name>.<config>.<seed>" with its seconds, or with the
reason and the log's last lines after a failure; the lines starting with "PERF " that the
runs printed, also written to build/test/perf.txt; a line
    TIME: <s> s wall; builds <s> s, runs <s> s in all; longest runs: ...
(the runner's wall time, the builds' and the runs' seconds summed); "XFAIL: k" and "XPASS: k";
and last "N passed, M failed", where M counts every failure, listed or not, so that none is hidden.
The exit status is 0 only if no unlisted failure occurred and at least one run executed. A
setup error (a bad list or known-issue line, an unknown test name, an empty selection, no
Verilator) is reported and ends with "0 passed, 1 failed".
"""

import argparse
import concurrent.futures
import heapq
import itertools
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

# Configuration name (make CONFIG=...) and the esk_pkg constant it selects.
# lint/common.sh holds the same table.
CONFIGS = {"tensor": "esk_pkg::EskCfgTensorArray", "bringup": "esk_pkg::EskCfgBringUp"}
ANY = "any"  # configuration label of a configuration-independent test

MIN_VERILATOR = (5, 52)
MIN_MAKE = (4, 4)  # the job server on a named pipe (--jobserver-auth=fifo:)
VERILATOR_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "-Wall", "-Wno-fatal",
                   "--x-initial", "unique", "--x-assign", "unique"]
# C++ optimization of the make step: -O1 for the code that runs every cycle, -O0 for the code
# that runs once; the tensor-array builds take too long at -Os.
MAKE_VARS = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
# A test built with either writes a coverage file per run.
COVERAGE_FLAGS = ("--coverage-user", "--coverage-line")
NAME_RE = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
KNOWN_RE = re.compile(r"^- test ([A-Za-z_][A-Za-z0-9_]*)(?:\.([A-Za-z0-9_]+))?: (\S.*)$")
BAD_LINE_RE = re.compile(r"^(\[[^\]]*\] *)?(FAIL|%Error|%Fatal)")
LOG_TAIL = 15  # lines of a failing log shown on the console
SB_RE = re.compile(r"^SCOREBOARD checks: B (\d+), R (\d+), CSR (\d+), external MSI (\d+), "
                   r"line (\d+); mismatches (\d+)$")

_active = set()  # process groups still running, killed on interrupt
_active_lock = threading.Lock()


class SetupError(Exception):
    pass


def has_coverage(test, cfg):
    return any(flag in test.args_for(cfg) for flag in COVERAGE_FLAGS)


def split_config(arg):
    """(config, argument) of an extra argument written <config>:<argument>, else (None, arg)."""
    qual, sep, rest = arg.partition(":")
    return (qual, rest) if sep and qual in CONFIGS else (None, arg)


def is_plusarg(arg):
    return arg.startswith("+") and not arg.startswith(("+define+", "+incdir+"))


def tool_version(tool, pattern):
    """(what `tool --version` prints, its (major, minor) by pattern or (0, 0)); ("", (0, 0))
    when the tool is not on PATH."""
    if shutil.which(tool) is None:
        return "", (0, 0)
    text = subprocess.run([tool, "--version"], capture_output=True, text=True,
                          stdin=subprocess.DEVNULL).stdout.strip()
    m = re.match(pattern, text)
    return text, ((int(m.group(1)), int(m.group(2))) if m else (0, 0))


def split_make_vars(args):
    """(Verilator arguments, make variables) of a build's extra arguments: each pair
    -MAKEFLAGS <VAR=value> goes to the make step."""
    vl_args, make_vars = [], []
    it = iter(args)
    for arg in it:
        if arg == "-MAKEFLAGS":
            make_vars.append(next(it, ""))
        else:
            vl_args.append(arg)
    return vl_args, make_vars


class Test:
    def __init__(self, name, top, configs, seeds, filelist, extra, lineno):
        self.name, self.top, self.configs, self.seeds = name, top, configs, seeds
        self.filelist, self.lineno = filelist, lineno
        self.extra = [a for a in extra if not is_plusarg(split_config(a)[1])]
        self.plusargs = [a for a in extra if is_plusarg(split_config(a)[1])]

    def plusargs_for(self, cfg):
        """The run-time plusargs at configuration cfg (<config>:<plusarg> only there)."""
        args = []
        for a in self.plusargs:
            qual, arg = split_config(a)
            if qual in (None, cfg):
                args.append(arg)
        return args

    def args_for(self, cfg):
        """The extra Verilator arguments at configuration cfg (<config>:<arg> only there)."""
        args = []
        for a in self.extra:
            qual, arg = split_config(a)
            if qual in (None, cfg):
                args.append(arg)
        return args

    def build_key(self, cfg):
        return (self.top, self.filelist, tuple(self.args_for(cfg)), cfg)


def parse_tests(path):
    """Read the test list; raise SetupError on any line it cannot read."""
    if not os.path.isfile(path):
        raise SetupError(f"test list {path} not found")
    tests, names = [], set()
    with open(path, encoding="utf-8") as f:
        for lineno, raw in enumerate(f, 1):
            where = f"{path}:{lineno}"
            if not raw.strip() or raw.lstrip().startswith("#"):
                continue
            parts = re.split(r"\s#", raw.rstrip("\n"), maxsplit=1)
            code, comment = parts[0], (parts[1] if len(parts) > 1 else "")
            try:
                fields = shlex.split(code)
            except ValueError as e:
                raise SetupError(f"{where}: {e}")
            if len(fields) < 5:
                raise SetupError(f"{where}: expected <name> <top> <configs> <seeds> <filelist.f>")
            name, top, cfgs, seeds, filelist, extra = *fields[:5], fields[5:]
            if not NAME_RE.match(name) or not NAME_RE.match(top):
                raise SetupError(f"{where}: test and top-module names must be identifiers")
            if name in names:
                raise SetupError(f"{where}: test {name} is listed twice")
            names.add(name)
            if cfgs == "-":
                configs = [ANY]
            else:
                configs = cfgs.split(",")
                if any(c not in CONFIGS for c in configs) or len(set(configs)) != len(configs):
                    raise SetupError(f"{where}: configs must be tensor, bringup, "
                                     "tensor,bringup or -")
            try:
                seed_list = [int(s) for s in seeds.split(",")]
            except ValueError:
                raise SetupError(f"{where}: seeds must be a comma list of integers")
            if any(s <= 0 for s in seed_list) or len(set(seed_list)) != len(seed_list):
                raise SetupError(f"{where}: seeds must be distinct positive integers")
            for arg in extra:
                qual, plain = split_config(arg)
                if qual is not None and qual not in configs:
                    raise SetupError(f"{where}: {arg}: the test does not run at {qual}")
                arg = plain
                if arg.startswith("-Wno-") and not comment.strip():
                    raise SetupError(f"{where}: {arg} needs its reason in a trailing '# ' comment")
                if "march=native" in arg:
                    raise SetupError(f"{where}: -march=native is not allowed")
            tests.append(Test(name, top, configs, seed_list, filelist, extra, lineno))
    return tests


def parse_known_issues(path):
    """Return {(name, config or None): reason} from the README's Known issues section."""
    if not os.path.isfile(path):
        raise SetupError(f"{path} not found (its '## Known issues' section lists failing tests)")
    known, in_section, found = {}, False, False
    with open(path, encoding="utf-8") as f:
        for lineno, raw in enumerate(f, 1):
            line = raw.rstrip()
            if re.match(r"^#{1,2} ", line):
                in_section = line == "## Known issues"
                found = found or in_section
                continue
            if not in_section or not line.startswith("- test"):
                continue
            m = KNOWN_RE.match(line)
            if not m or (m.group(2) is not None and m.group(2) not in list(CONFIGS) + [ANY]):
                raise SetupError(f"{path}:{lineno}: cannot read known issue '{line}' "
                                 "(form: '- test <name>[.<config>]: <reason>')")
            known[(m.group(1), m.group(2))] = m.group(3)
    if not found:
        raise SetupError(f"{path} has no '## Known issues' section")
    return known


def run_logged(cmd, cwd, log_path, timeout, env=None, append=False):
    """Run cmd with its output in log_path (appended to it with append); return (exit status
    or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log_path, "ab" if append else "wb") as log:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True, env=env)
        with _active_lock:
            _active.add(proc.pid)
        try:
            status = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            status = None
        finally:
            with _active_lock:
                _active.discard(proc.pid)
    return status, time.monotonic() - start


def log_tail(path, n=LOG_TAIL):
    try:
        with open(path, encoding="utf-8", errors="replace") as f:
            lines = f.read().splitlines()
    except OSError:
        return []
    return ["    | " + line[:200] for line in lines[-n:]]


class Build:
    """One build (a distinct build key) and every test and configuration that shares it."""

    def __init__(self, seq, test, cfg):
        self.seq, self.test, self.cfg = seq, test, cfg  # the first test of the key names it
        self.users = []  # (test, cfg) sharing the build, in list order
        self.done = concurrent.futures.Future()  # (error or None, seconds, log, folder)
        self.runs = {}  # (test name, cfg): [(seed, future of the run's result)]


class Runner:
    """Runs the builds and the runs on one budget of CPU slots (--jobs, default nproc).

    The slots are the tokens of a make job server that the builds' make steps share. The
    dispatcher takes a token for each run and each build it starts, and the job gives it back
    when it ends; a make step takes a token for each compilation job beyond its first. At most
    four builds (nproc/2) run at once. The tensor-array builds are queued first, then the
    others, each group with the builds that most runs wait for first. Ranks: tensor-array
    builds, other builds, runs; a job starts only while no job of a higher rank may start and
    no make step of a higher rank runs. Runs are started tensor-array first (they are the
    longest), each group longest first by the seconds recorded in <build dir>/times.txt by an
    earlier run (list order without a record)."""

    def __init__(self, args, root):
        self.args, self.root = args, root
        self.build_dir = os.path.abspath(args.build_dir)
        nproc = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") \
            else (os.cpu_count() or 1)
        self.cores = args.jobs or nproc
        self.max_builds = min(4, max(1, self.cores // 2))
        self.cv = threading.Condition()
        self.held = 0  # slots (tokens) held by the builds and runs in progress
        self.pool_suspect = False  # a make step was killed and may have taken tokens with it
        self.active_builds = 0
        self.makes = {"tensor": 0, "other": 0}  # make steps running, by rank of their build
        self.pool_path, self.pool = self.open_pool()
        self.build_q = []  # builds not started, in start order
        self.run_q = []  # heap of (priority, sequence, build, test, seed)
        self.open_jobs = 0  # builds and runs queued or in progress
        self.times = self.read_times()
        self.new_times = {}
        self.order = itertools.count()  # ties in the run queue go in queueing order

    # -- job server -------------------------------------------------------------------------
    def open_pool(self):
        """Create the job server's named pipe holding one token per CPU slot."""
        os.makedirs(self.build_dir, exist_ok=True)
        path = os.path.join(self.build_dir, "jobserver.fifo")
        if os.path.lexists(path):
            os.remove(path)
        os.mkfifo(path)
        fd = os.open(path, os.O_RDWR)  # read and write ends: opening never blocks
        os.write(fd, b"+" * self.cores)
        return path, fd

    def close_pool(self):
        os.close(self.pool)
        os.remove(self.pool_path)

    def refill_pool(self):
        """With no make step running, put back every token that is not held. Called locked."""
        os.set_blocking(self.pool, False)
        try:
            while True:
                try:
                    if not os.read(self.pool, 64):
                        break
                except BlockingIOError:
                    break
        finally:
            os.set_blocking(self.pool, True)
        os.write(self.pool, b"+" * (self.cores - self.held))
        self.pool_suspect = False

    def make_env(self):
        """Environment of a make step: a client of the job server, nothing of an outer make."""
        env = {k: v for k, v in os.environ.items()
               if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
        env["MAKEFLAGS"] = f"-j --jobserver-auth=fifo:{self.pool_path}"
        return env

    # -- timing record ----------------------------------------------------------------------
    def times_path(self):
        return os.path.join(self.build_dir, "times.txt")

    def read_times(self):
        times = {}
        try:
            with open(self.times_path(), encoding="utf-8") as f:
                for line in f:
                    parts = line.split()
                    if len(parts) == 2:
                        try:
                            times[parts[0]] = float(parts[1])
                        except ValueError:
                            pass
        except OSError:
            pass
        return times

    def write_times(self):
        times = dict(self.times)
        times.update(self.new_times)
        os.makedirs(self.build_dir, exist_ok=True)
        with open(self.times_path(), "w", encoding="utf-8") as f:
            f.write("".join(f"{k} {v:.1f}\n" for k, v in sorted(times.items())))

    # -- queueing ---------------------------------------------------------------------------
    def plan(self, selected):
        """Group the selected (test, cfg) pairs into builds; queue the builds. Returns
        {(test name, cfg): build}."""
        builds, by_pair = {}, {}
        for t, c in selected:
            key = t.build_key(c)
            b = builds.get(key)
            if b is None:
                b = builds[key] = Build(len(builds), t, c)
            b.users.append((t, c))
            b.runs[(t.name, c)] = [(seed, concurrent.futures.Future()) for seed in t.seeds]
            by_pair[(t.name, c)] = b

        def order(b):
            nruns = sum(len(t.seeds) for t, _ in b.users)
            recorded = self.times.get(f"build:{b.test.name}.{b.cfg}", 0.0)
            return (b.cfg != "tensor", -recorded, -nruns, b.seq)

        with self.cv:
            self.build_q = sorted(builds.values(), key=order)
            self.open_jobs = len(self.build_q) + sum(len(t.seeds) for t, _ in selected)
        return by_pair

    def start(self):
        threading.Thread(target=self.dispatch, daemon=True).start()

    def next_job(self):
        """The job to start next by rank, or None. Locked."""
        if self.build_q and self.active_builds < self.max_builds:
            tensor = self.build_q[0].cfg == "tensor"
            return "build" if tensor or self.makes["tensor"] == 0 else None
        return "run" if self.run_q and not any(self.makes.values()) else None

    def make_step(self, b, running):
        """Count a build's make step in or out of the running ones (its rank waits on it)."""
        with self.cv:
            self.makes["tensor" if b.cfg == "tensor" else "other"] += 1 if running else -1
            self.cv.notify_all()

    def dispatch(self):
        """Start builds and runs as tokens come free, until every job has finished."""
        while True:
            with self.cv:
                while self.open_jobs > 0 and self.next_job() is None:
                    self.cv.wait()
                if self.open_jobs == 0:
                    self.close_pool()
                    return
                if self.pool_suspect and self.active_builds == 0:
                    self.refill_pool()
            token = os.read(self.pool, 1)  # blocks until a slot is free
            with self.cv:
                kind = self.next_job()
                if kind is None:  # the job was taken meanwhile: give the slot back
                    os.write(self.pool, token)
                    continue
                self.held += 1
                if kind == "build":
                    b = self.build_q.pop(0)
                    self.active_builds += 1
                    threading.Thread(target=self.do_build, args=(b,), daemon=True).start()
                else:
                    _prio, _seq, b, test, seed, fut = heapq.heappop(self.run_q)
                    threading.Thread(target=self.do_run, args=(b, test, seed, fut),
                                     daemon=True).start()

    def finish_job(self):
        with self.cv:
            self.held -= 1
            os.write(self.pool, b"+")
            self.open_jobs -= 1
            self.cv.notify_all()

    def do_build(self, b):
        try:
            result = self.compile(b)
        except Exception as e:  # an unexpected failure must not hang the tests sharing it
            result = (f"build crashed: {e}", 0.0, None, None)
        error, secs, _log, work = result
        if not error:
            self.new_times[f"build:{b.test.name}.{b.cfg}"] = secs
        with self.cv:
            self.active_builds -= 1
            if error and error.startswith(("build timed out", "build crashed")):
                self.pool_suspect = True
            for t, c in b.users:
                for seed, fut in b.runs[(t.name, c)]:
                    if error:
                        fut.set_result(None)  # not run: the build failed
                        self.open_jobs -= 1
                    else:
                        recorded = self.times.get(f"{t.name}.{c}.{seed}", 0.0)
                        prio = (c != "tensor", -recorded, b.seq)
                        heapq.heappush(self.run_q, (prio, next(self.order), b, t, seed, fut))
        b.done.set_result(result)
        self.finish_job()

    def do_run(self, b, test, seed, fut):
        try:
            result = self.run(b.done.result()[3], seed, test, b.cfg)
        except Exception as e:
            result = (f"run crashed: {e}", 0.0, None, ([], None))
        if result[0] is None:
            self.new_times[f"{test.name}.{b.cfg}.{seed}"] = result[1]
        fut.set_result(result)
        self.finish_job()

    def compile(self, b):
        """Verilate and compile; return (error or None, seconds, log path, build folder)."""
        test, cfg = b.test, b.cfg
        work = os.path.join(self.build_dir, f"{test.name}.{cfg}")
        os.makedirs(work, exist_ok=True)
        for old in os.listdir(work):
            if old == "sim" or (old.startswith("run.") and old.endswith(".log")):
                os.remove(os.path.join(work, old))
        log = os.path.join(work, "build.log")
        if not os.path.isfile(os.path.join(self.root, test.filelist)):
            with open(log, "w") as f:
                f.write(f"file list {test.filelist} not found\n")
            return f"file list {test.filelist} not found", 0.0, log, work
        vl_args, make_vars = split_make_vars(test.args_for(cfg))
        cmd = ["verilator"] + VERILATOR_FLAGS + (
            ["--output-groups", str(self.args.output_groups)]
            if self.args.output_groups else []) + [
            "--top-module", test.top,
            "--Mdir", work, "-o", "sim", "-f", test.filelist]
        if cfg != ANY:
            cmd.append(f"+define+ESK_DEFAULT_CFG={CONFIGS[cfg]}")
        cmd += vl_args
        limit = self.args.build_timeout
        status, secs = run_logged(cmd, self.root, log, limit)
        if status == 0:
            make = ["make", "-C", work, "-f", f"V{test.top}.mk"] + MAKE_VARS + make_vars
            self.make_step(b, True)
            try:
                status, make_secs = run_logged(make, self.root, log, max(1.0, limit - secs),
                                               env=self.make_env(), append=True)
            finally:
                self.make_step(b, False)
            secs += make_secs
        if status is None:
            return f"build timed out after {limit} s", secs, log, work
        if status != 0 or not os.path.isfile(os.path.join(work, "sim")):
            return f"build error (exit status {status})", secs, log, work
        return None, secs, log, work

    def run(self, work, seed, test, cfg):
        """Run one seed; return (reason of failure or None, seconds, log path, PERF lines)."""
        log = os.path.join(work, f"run.{test.name}.{seed}.log")
        cmd = [os.path.join(work, "sim"), f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"] + test.plusargs_for(cfg)
        if has_coverage(test, cfg):
            cov = os.path.join(work, f"coverage.{test.name}.{seed}.dat")
            if os.path.exists(cov):
                os.remove(cov)
            cmd.append(f"+verilator+coverage+file+{cov}")
        status, secs = run_logged(cmd, self.root, log, self.args.timeout)
        with open(log, encoding="utf-8", errors="replace") as f:
            lines = f.read().splitlines()
        perf = [line for line in lines if line.startswith("PERF ")]
        sb = [SB_RE.match(line) for line in lines if line.startswith("SCOREBOARD ")]
        sb = [m for m in sb if m]
        counts = (sum(int(g) for g in sb[-1].groups()[:5]), int(sb[-1].group(6))) if sb else None
        bad = next((line for line in lines if BAD_LINE_RE.match(line)), None)
        if status is None:
            reason = f"timed out after {self.args.timeout} s"
        elif status < 0:
            reason = f"killed by signal {-status}"
        elif status != 0:
            reason = f"exit status {status}" + (f": {bad[:160]}" if bad else "")
        elif bad:
            reason = bad[:160]
        elif not any(line.rstrip() == "PASS" for line in lines):
            reason = "no PASS line"
        else:
            reason = None
        if self.args.soak and counts is None and reason is None:
            reason = "no SCOREBOARD line (soak counts)"
        return reason, secs, log, (perf, counts)


def main():
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--config", default="all", help="tensor, bringup or all (default)")
    ap.add_argument("--tests", default="", help="comma list of test names (default: all)")
    ap.add_argument("--list", default=os.path.join(root, "dv", "tests.list"))
    ap.add_argument("--readme", default=os.path.join(root, "README.md"))
    ap.add_argument("--build-dir", default=os.path.join(root, "build", "test"))
    ap.add_argument("--timeout", type=int, default=300, help="seconds per run (default 300)")
    ap.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    ap.add_argument("--jobs", type=int, default=0,
                    help="CPU slots for builds and runs (default nproc)")
    ap.add_argument("--seeds", default="", help="a-b: these seeds for every selected test")
    ap.add_argument("--plusarg", action="append", default=[], help="extra run-time plusarg")
    ap.add_argument("--soak", action="store_true", help="sum the scoreboard counts of the runs")
    ap.add_argument("--output-groups", type=int, default=0,
                    help="C++ files a model is grouped into (default: Verilator's own)")
    ap.add_argument("--no-coverage", action="store_true",
                    help="build without the list's --coverage* arguments")
    args = ap.parse_args()

    try:
        if args.config not in ("all", *CONFIGS):
            raise SetupError(f"unknown CONFIG '{args.config}' (use tensor, bringup or all)")
        verilator = shutil.which("verilator")
        if verilator is None:
            raise SetupError("verilator is not on PATH")
        version, vl_release = tool_version("verilator", r"Verilator (\d+)\.(\d+)")
        if vl_release < MIN_VERILATOR:
            raise SetupError(f"{verilator} is '{version}'; Verilator 5.052 or later is needed")
        if tool_version("make", r"GNU Make (\d+)\.(\d+)")[1] < MIN_MAKE:
            raise SetupError("GNU make 4.4 or later is needed (its job server on a named pipe)")
        tests = parse_tests(args.list)
        known = parse_known_issues(args.readme)
        names = {t.name for t in tests}
        for (name, _cfg) in known:
            if name not in names:
                print(f"WARNING: known issue names test {name}, which is not in {args.list}")
        wanted = [n for n in args.tests.split(",") if n]
        unknown = [n for n in wanted if n not in names]
        if unknown:
            raise SetupError(f"unknown test(s): {', '.join(unknown)}")
        selected = [(t, c) for t in tests if not wanted or t.name in wanted
                    for c in t.configs if c == ANY or args.config in ("all", c)]
        if not selected:
            raise SetupError("no test selected")
        if args.seeds:
            m = re.match(r"^(\d+)-(\d+)$", args.seeds)
            if not m or int(m.group(1)) < 1 or int(m.group(2)) < int(m.group(1)):
                raise SetupError(f"--seeds must be <a>-<b> with 1 <= a <= b, not '{args.seeds}'")
            for t in tests:
                t.seeds = list(range(int(m.group(1)), int(m.group(2)) + 1))
        if args.no_coverage:
            for t in tests:
                t.extra = [a for a in t.extra if not split_config(a)[1].startswith("--coverage")]
        for arg in args.plusarg:
            if not is_plusarg(arg):
                raise SetupError(f"--plusarg {arg} is not a run-time plusarg")
            for t in tests:
                t.plusargs.append(arg)
    except SetupError as e:
        print(f"ERROR: {e}")
        print("0 passed, 1 failed")
        return 1

    runner = Runner(args, root)
    wall_start = time.monotonic()
    by_pair = runner.plan(selected)
    nbuilds = len({id(b) for b in by_pair.values()})
    print(version, flush=True)
    print(f"test: {nbuilds} builds, {sum(len(t.seeds) for t, _ in selected)} runs on "
          f"{runner.cores} CPU slots (job server {os.path.relpath(runner.pool_path, root)}); "
          f"builds {runner.max_builds} at a time; CONFIG={args.config}", flush=True)
    runner.start()
    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    executed, perf_lines, cov_files, cov_runs = 0, [], [], []
    soak = {}  # test.config: [runs, checked, mismatches]
    by_issue = {}  # known-issue key: [runs passed, runs or builds failed]

    def report(status, ident, detail, log, key=None):
        counts[status] += 1
        if key is not None:
            by_issue.setdefault(key, [0, 0])[0 if status == "XPASS" else 1] += 1
        line = f"{status} {ident}" + (f": {detail}" if detail else "")
        if status == "XPASS":
            line = f"*** {line} (listed in Known issues) ***"
        print(line, flush=True)
        if status in ("FAIL", "XFAIL") and log:
            print("\n".join(log_tail(log) + [f"    log: {os.path.relpath(log, root)}"]),
                  flush=True)

    build_secs, run_secs = 0.0, []
    reported_builds = set()
    for test, cfg in selected:
        ident = f"{test.name}.{cfg}"
        key = next((k for k in ((test.name, cfg), (test.name, None)) if k in known), None)
        listed = known.get(key)
        b = by_pair[(test.name, cfg)]
        error, secs, blog, _work = b.done.result()
        if error:
            detail = error + (f" (known issue: {listed})" if listed else "")
            report("XFAIL" if listed else "FAIL", ident, detail, blog, key)
            continue
        if id(b) not in reported_builds:
            reported_builds.add(id(b))
            build_secs += secs
            print(f"BUILD {b.test.name}.{b.cfg} ({secs:.0f} s)", flush=True)
        for seed, rfut in b.runs[(test.name, cfg)]:
            reason, secs, rlog, (perf, sbc) = rfut.result()
            run_secs.append((secs, f"{ident}.{seed}"))
            executed += 1
            if args.soak:
                entry = soak.setdefault(ident, [0, 0, 0])
                entry[0] += 1
                if sbc:
                    entry[1] += sbc[0]
                    entry[2] += sbc[1]
            perf_lines += [f"{ident}.{seed}: {p}" for p in perf]
            cov = os.path.join(os.path.dirname(rlog), f"coverage.{test.name}.{seed}.dat")
            if has_coverage(test, cfg):
                if os.path.isfile(cov):
                    cov_files.append(cov)
                    cov_runs.append(f"{ident}.{seed}")
                elif reason is None:
                    reason = "no coverage file written"
            if reason is None:
                report("XPASS" if listed else "PASS", f"{ident}.{seed}", f"{secs:.0f} s", None,
                       key)
            else:
                detail = reason + (f" (known issue: {listed})" if listed else "")
                report("XFAIL" if listed else "FAIL", f"{ident}.{seed}", detail, rlog, key)

    runner.write_times()
    os.makedirs(runner.build_dir, exist_ok=True)
    perf_path = os.path.join(runner.build_dir, "perf.txt")
    with open(perf_path, "w", encoding="utf-8") as f:
        f.write("".join(p + "\n" for p in perf_lines))
    if perf_lines:
        print(f"Performance (also in {os.path.relpath(perf_path, root)}):")
        print("\n".join("  " + p for p in perf_lines))
    cov_db = os.path.join(runner.build_dir, "coverage.dat")
    cov_list = os.path.join(runner.build_dir, "coverage.runs")
    for old in (cov_db, cov_list):  # never leave the database of an earlier run behind
        if os.path.exists(old):
            os.remove(old)
    if cov_files:
        merge = subprocess.run(["verilator_coverage", "--write", cov_db] + cov_files,
                               capture_output=True, text=True, stdin=subprocess.DEVNULL)
        if merge.returncode != 0 or not os.path.isfile(cov_db):
            print(f"FAIL coverage: verilator_coverage could not merge {len(cov_files)} files: "
                  f"{(merge.stdout + merge.stderr).strip()[:300]}")
            counts["FAIL"] += 1
        else:
            with open(cov_list, "w", encoding="utf-8") as f:
                f.write("".join(r + "\n" for r in cov_runs))
            print(f"Coverage database: {os.path.relpath(cov_db, root)} "
                  f"({len(cov_files)} runs merged, listed in {os.path.relpath(cov_list, root)})")
    if executed == 0:
        print("ERROR: no simulation ran")
    for (name, cfg), (npass, nfail) in by_issue.items():
        if nfail == 0:
            line = f"- test {name}" + (f".{cfg}" if cfg else "")
            print(f"*** XPASS: every selected run under the known issue '{line}' passed: "
                  "the line can go once every configuration and seed passes ***")
    if args.soak:
        total = [0, 0, 0]
        for ident, (runs, checked, mism) in soak.items():
            print(f"SOAK {ident}: {runs} runs, {checked} checked transactions, {mism} mismatches")
            total = [total[0] + runs, total[1] + checked, total[2] + mism]
        print(f"SOAK total: {total[0]} runs, {total[1]} checked transactions, "
              f"{total[2]} mismatches")
    longest = ", ".join(f"{name} {secs:.0f} s" for secs, name in sorted(run_secs)[::-1][:5])
    print(f"TIME: {time.monotonic() - wall_start:.0f} s wall; builds {build_secs:.0f} s, runs "
          f"{sum(secs for secs, _ in run_secs):.0f} s in all; longest runs: {longest or 'none'}")
    print(f"XFAIL: {counts['XFAIL']}")
    print(f"XPASS: {counts['XPASS']}")
    print(f"{counts['PASS'] + counts['XPASS']} passed, {counts['FAIL'] + counts['XFAIL']} failed")
    return 0 if counts["FAIL"] == 0 and executed > 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        with _active_lock:
            for pgid in list(_active):
                try:
                    os.killpg(pgid, signal.SIGKILL)
                except OSError:
                    pass
        print("interrupted")
        print("0 passed, 1 failed")
        sys.exit(130)
