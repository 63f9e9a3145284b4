#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import glob
import itertools
import json
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PASS_MARK = "BNL_TEST_PASS"
CHECKERS = "rtl/bnl_checkers.f"
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
KNOWN_MISSES = os.path.join(ROOT, "dv", "coverage_known_misses.txt")
KNOWN_FAILURES = os.path.join(ROOT, "dv", "known_failures.list")
PLAN = os.path.join(ROOT, "doc", "verification.rst")
TARGET = 90.0

# Toggle coverage stays off, and DFG is off because it folds the wide SECDED
# decoders of the tables into one expression of over 100,000 lines, which the
# C++ compiler takes minutes over.
VERILATOR_OPTIONS = ["--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
                     "--coverage-user", "-fno-dfg", "-Wno-fatal"]

# Line and branch points are placed only in the design. Testbench and checker
# files keep their cover points and covergroups.
UNCOUNTED = ["dv/*", "rtl/*_checker.sv", "rtl/*_bind.sv"]

# C++ optimization of the coverage models. The testbench's initial block, with
# every test task inlined, becomes one coroutine of over 200,000 lines, and a
# file that large is built without optimization.
OPT_FAST = "-O1"
OPT_SLOW = "-O0"
OPT_GLOBAL = "-O1"
LARGE_FILE = 4_000_000


# TESTS
def read_tests(selection):
    tests = []
    for listing in sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.list"))):
        folder = os.path.basename(os.path.dirname(listing))
        with open(listing) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = line.split()
                if len(fields) < 4:
                    sys.exit(f"{listing}:{number}: expected name, file list, top and seed")
                name, file_list, top, seed = fields[:4]
                if selection and not any(word in name for word in selection):
                    continue
                extra = fields[4:]
                tests.append(dict(folder=folder, name=name, file_list=file_list, top=top,
                                  seed=seed,
                                  plusargs=[arg for arg in extra if arg.startswith("+")],
                                  dropped=[arg for arg in extra if not arg.startswith("+")]))
    return tests


def read_known_failures():
    known = set()
    if os.path.exists(KNOWN_FAILURES):
        with open(KNOWN_FAILURES) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    known.add(line.split()[0])
    return known


# BUILDS
def design_list(folder):
    """Build list of a top-level test folder: top, top_min and top_max pick default, min, max."""
    if folder == "top":
        return "rtl/build/default.f"
    if folder.startswith("top_"):
        return f"rtl/build/{folder[len('top_'):]}.f"
    return None


def build_key(test):
    return (test["folder"], test["file_list"], test["top"])


def build_name(key):
    folder, file_list, top = key
    stem = os.path.splitext(os.path.basename(file_list))[0]
    return f"{folder}_{stem}_{top}"


def flatten_lists(arguments, seen, repeated):
    """Options and sources of nested file lists, each source file once."""
    flat = []
    tokens = list(arguments)
    while tokens:
        token = tokens.pop(0)
        if token == "-f":
            with open(os.path.join(ROOT, tokens.pop(0))) as handle:
                nested = []
                for line in handle:
                    nested += line.split("//", 1)[0].split("#", 1)[0].split()
            flat += flatten_lists(nested, seen, repeated)
        elif token.startswith(("+", "-")):
            flat.append(token)
        elif token in seen:
            repeated.append(token)
        else:
            seen.add(token)
            flat.append(token)
    return flat


class Slots:
    """A make jobserver shared by every C++ build and every test run."""

    def __init__(self, folder, jobs):
        self.path = os.path.join(folder, "jobserver.fifo")
        if os.path.exists(self.path):
            os.remove(self.path)
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        os.write(self.fd, b"+" * jobs)

    def take(self):
        return os.read(self.fd, 1)

    def give(self, token):
        os.write(self.fd, token)

    def makeflags(self):
        return f" -j --jobserver-auth=fifo:{self.path}"


class Dispatcher:
    """Starts queued jobs by priority, each once it holds a slot."""

    def __init__(self, slots):
        self.slots = slots
        self.queue = queue.PriorityQueue()
        self.order = itertools.count()
        self.thread = threading.Thread(target=self.loop, daemon=True)
        self.thread.start()

    def submit(self, priority, function, *arguments):
        future = concurrent.futures.Future()
        self.queue.put((priority, next(self.order), function, arguments, future))
        return future

    def loop(self):
        while True:
            _, _, function, arguments, future = self.queue.get()
            token = self.slots.take()
            threading.Thread(target=self.work, args=(token, function, arguments, future),
                             daemon=True).start()

    def work(self, token, function, arguments, future):
        try:
            future.set_result(function(*arguments))
        except Exception as error:  # reported by the caller
            future.set_exception(error)
        finally:
            self.slots.give(token)


def timed(command, cpu_file):
    """The command under /usr/bin/time, which writes its CPU seconds, children included."""
    if not os.path.exists("/usr/bin/time"):
        return command
    return ["/usr/bin/time", "-f", "%U %S", "-o", cpu_file] + command


def cpu_seconds(cpu_file):
    try:
        with open(cpu_file) as handle:
            user, system = handle.read().split()[-2:]
        return float(user) + float(system)
    except (OSError, ValueError):
        return 0.0


def verilate(key, build_dir):
    folder, file_list, top = key
    model = os.path.join(build_dir, "models", build_name(key))
    os.makedirs(model, exist_ok=True)
    prefix = []
    design = design_list(folder)
    if design:
        prefix = ["-f", design, "-f", CHECKERS]
    log_path = os.path.join(model, "build.log")
    # A source named by two nested lists is read once, as every simulator reads a
    # module once.
    repeated = []
    try:
        flat = flatten_lists(prefix + ["-f", file_list], set(), repeated)
    except OSError as error:
        with open(log_path, "w") as handle:
            handle.write(f"%Error: {error}\n")
        return dict(ok=False, log=log_path, verilate=0.0)
    flat_list = os.path.join(model, "sources.f")
    with open(flat_list, "w") as handle:
        handle.write("\n".join(flat) + "\n")
    control = os.path.join(model, "coverage.vlt")
    with open(control, "w") as handle:
        handle.write("`verilator_config\n")
        for pattern in UNCOUNTED:
            handle.write(f'coverage_off -file "{pattern}"\n')
        for pattern, lines, _ in read_exclusions():
            if lines:
                handle.write(f'coverage_off -file "{pattern}" -lines {lines}\n')
    command = ["verilator"] + VERILATOR_OPTIONS + [control, "-f", flat_list, "--top-module", top,
                                                   "-Mdir", os.path.join(model, "obj"),
                                                   "-o", "model"]
    started = time.time()
    cpu_file = os.path.join(model, "verilate.cpu")
    result = subprocess.run(timed(command, cpu_file), cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace")
    with open(log_path, "w") as handle:
        for path in repeated:
            handle.write(f"listed twice, read once: {path}\n")
        handle.write(" ".join(command) + "\n" + result.stdout)
    return dict(ok=result.returncode == 0, log=log_path, verilate=time.time() - started,
                verilate_cpu=cpu_seconds(cpu_file), obj=os.path.join(model, "obj"), top=top)


def compile_model(state, slots):
    obj = state["obj"]
    # Files too large to optimize in reasonable time are built at -O0
    large = [name for name in sorted(os.listdir(obj))
             if name.endswith(".cpp") and os.path.getsize(os.path.join(obj, name)) > LARGE_FILE]
    extra = os.path.join(obj, "coverage_opt.mk")
    with open(extra, "w") as handle:
        for name in large:
            # The precompiled header was built at OPT_FAST and does not match
            handle.write(f"{name[:-4]}.o: override OPT_FAST = -O0\n")
            handle.write(f"{name[:-4]}.o: override VK_PCH_I_FAST = -include $(VK_PCH_H)\n")
    command = ["make", "-f", f"V{state['top']}.mk", "-f", "coverage_opt.mk",
               f"OPT_FAST={OPT_FAST}", f"OPT_SLOW={OPT_SLOW}", f"OPT_GLOBAL={OPT_GLOBAL}"]
    # Every model is built with the same options, so the Verilator runtime built for
    # one is copied into the others. The copies are newer than the model's makefile,
    # so make keeps them.
    runtime = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(obj))), "runtime")
    os.makedirs(runtime, exist_ok=True)
    for name in glob.glob1(runtime, "*.o"):
        shutil.copy(os.path.join(runtime, name), os.path.join(obj, name))

    # The caller's slot is make's first job, and make takes more from the pool.
    env = dict(os.environ, MAKEFLAGS=slots.makeflags())
    started = time.time()
    cpu_file = os.path.join(obj, "compile.cpu")
    result = subprocess.run(timed(command, cpu_file), cwd=obj, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace")
    state["compile_cpu"] = cpu_seconds(cpu_file)
    if result.returncode == 0:
        for name in glob.glob(os.path.join(obj, "verilated*.o")):
            target = os.path.join(runtime, os.path.basename(name))
            if not os.path.exists(target):
                shutil.copy(name, target + ".part")
                os.replace(target + ".part", target)
    with open(state["log"], "a") as handle:
        handle.write(" ".join(command) + "\n" + result.stdout)
    state["compile"] = time.time() - started
    state["large"] = large
    binary = os.path.join(obj, "model")
    state["ok"] = result.returncode == 0 and os.path.exists(binary)
    state["binary"] = binary
    return state


def last_error(log_path):
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()
    errors = [line for line in lines if "%Error" in line or "error:" in line]
    return (errors or lines[-1:] or ["empty log"])[0].strip()[:160]


# RUNS
def run(test, binary, build_dir, timeout):
    folder = os.path.join(build_dir, "runs", test["name"])
    os.makedirs(folder, exist_ok=True)
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}",
               f"+bnl_out_dir={folder}"] + test["plusargs"]
    started = time.time()
    # The test runs in a session of its own, so that a time-out stops the model
    # and not only the timing wrapper.
    process = subprocess.Popen(timed(command, os.path.join(folder, "run.cpu")), cwd=ROOT,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        code, verdict = process.returncode, None
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code, verdict = -1, "TIMEOUT"
    seconds = time.time() - started
    log_path = os.path.join(folder, "run.log")
    with open(log_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    if verdict is None:
        passed = code == 0 and any(line.strip() == PASS_MARK for line in output.splitlines())
        verdict = "PASS" if passed else "FAIL"
    if verdict == "PASS" and not os.path.exists(data):
        verdict = "NO DATA"
    test["span"] = (started, started + seconds)
    test["cpu"] = cpu_seconds(os.path.join(folder, "run.cpu"))
    print(f"{verdict:12s} {test['name']:44s} {seconds:7.1f} s", flush=True)
    return test, verdict, data, log_path, seconds


def run_failure(log_path):
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()[1:]
    marks = ("%Error", "%Fatal", "Assertion failed", "wall-clock", "Segmentation", "Aborted")
    hits = [line for line in lines if any(mark in line for mark in marks)]
    return (hits or lines[-1:] or ["no output"])[0].strip()[:160]


# COVERAGE DATA
def read_exclusions():
    """Exclusions as (pattern, lines or empty, reason). A whole file leaves the
    lcov data, and a line range gets no coverage points in the model."""
    rules = []
    if not os.path.exists(EXCLUSIONS):
        return rules
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            target, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{EXCLUSIONS}:{number}: an exclusion needs a reason")
            pattern, _, lines = target.partition(":")
            if lines and not re.fullmatch(r"\d+(-\d+)?", lines):
                sys.exit(f"{EXCLUSIONS}:{number}: expected PATH:FIRST-LAST")
            rules.append((pattern, lines, reason.strip()))
    return rules


def read_cover_points(path):
    """Named cover points and covergroup bins of a merged data file, summed over
    instances. Line and branch points are left to lcov."""
    covers = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                if line.startswith("C "):
                    sys.exit(f"{path}: unreadable coverage line: {line[:80]!r}")
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                          if "\x02" in item)
            kind = fields.get("t", "")
            if kind not in ("user", "covergroup"):
                continue
            where = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
            name = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
            if not name or name == "cover":
                name = f"{where}:{fields.get('l', '0')}"
            covers[(name, where)] += int(match.group(2))
    return covers


def lcov(*words):
    quiet = [] if "--summary" in words else ["--quiet"]
    result = subprocess.run(["lcov"] + quiet + ["--branch-coverage", "--ignore-errors",
                                                "unused,empty"] + list(words), cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace")
    if result.returncode != 0:
        sys.exit(f"lcov {' '.join(words)} failed:\n{result.stdout}")
    return result.stdout


def summary(tracefile):
    """Hit and total lines and branches as lcov's summary gives them."""
    text = lcov("--summary", tracefile)
    figures = {}
    for kind in ("lines", "branches"):
        match = re.search(rf"^\s*{kind}\.*: (?:[\d.]+% \((\d+) of (\d+) \w+\)|no data found)",
                          text, re.M)
        if not match:
            sys.exit(f"lcov --summary {tracefile}: no {kind} figure in:\n{text}")
        figures[kind] = (int(match.group(1) or 0), int(match.group(2) or 0))
    return figures


def design_tracefile(merged, build_dir, rules):
    """lcov data of the design files, with the excluded files removed."""
    info = os.path.join(build_dir, "merged.info")
    result = subprocess.run(["verilator_coverage", "-write-info", info, merged], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(info):
        sys.exit("verilator_coverage -write-info failed:\n" + result.stdout)
    design = os.path.join(build_dir, "design.info")
    # Verilator names the files relative to the repository
    lcov("--extract", info, "*rtl/*", "--output-file", design)
    removed = ["*" + pattern for pattern, lines, _ in rules if not lines]
    if removed:
        lcov("--remove", design, *removed, "--output-file", design)
    return design


def units_of(tracefile):
    units = set()
    with open(tracefile) as handle:
        for line in handle:
            if line.startswith("SF:"):
                path = line[3:].strip()
                parts = (os.path.relpath(path, ROOT) if os.path.isabs(path) else path).split("/")
                units.add(parts[1] if len(parts) > 2 else parts[0])
    return sorted(units)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_known_misses():
    """Cover points not yet reached, each with its reason (dv/coverage_known_misses.txt)."""
    known = {}
    if os.path.exists(KNOWN_MISSES):
        with open(KNOWN_MISSES) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def plan_names():
    """Cover point names given in the test plan's Cover points section."""
    if not os.path.exists(PLAN):
        return None
    with open(PLAN) as handle:
        text = handle.read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=]+\n)", text, re.M | re.S)
    if not match:
        return None
    return sorted(set(re.findall(r"``((?:c|cg)_[A-Za-z0-9_.]+)``", match.group(1))))


def report(design, covers, build_dir, out):
    # Lines and branches per unit and for the block
    below = []
    out.append(f"{'unit':10s} {'lines':>15s} {'line %':>7s} {'branches':>15s} {'branch %':>8s}")
    rows = []
    for unit in units_of(design):
        unit_file = os.path.join(build_dir, "units", unit + ".info")
        os.makedirs(os.path.dirname(unit_file), exist_ok=True)
        lcov("--extract", design, f"*rtl/{unit}/*", "--output-file", unit_file)
        rows.append((unit, summary(unit_file)))
    rows.append(("block", summary(design)))
    for unit, figures in rows:
        lines_hit, lines = figures["lines"]
        branches_hit, branches = figures["branches"]
        line_percent = percent(lines_hit, lines)
        branch_percent = percent(branches_hit, branches)
        mark = ""
        if line_percent < TARGET or branch_percent < TARGET:
            below.append(unit)
            mark = "  below target"
        out.append(f"{unit:10s} {lines_hit:7d}/{lines:<7d} {line_percent:6.1f}% "
                   f"{branches_hit:7d}/{branches:<7d} {branch_percent:7.1f}%{mark}")

    # Cover points by name. A miss in the known-misses list is reported as known
    # and does not fail the run, as a listed known failure does not fail a test run.
    out.append("")
    known = read_known_misses()
    missed_all = sorted(key for key, count in covers.items() if count == 0)
    missed = [key for key in missed_all if key[0] not in known]
    out.append(f"cover points hit: {len(covers) - len(missed_all)} of {len(covers)}"
               + (f", {len(missed_all) - len(missed)} known misses" if missed_all != missed
                  else ""))
    for (name, path), count in sorted(covers.items()):
        state = "hit" if count else ("KNOWN MISS" if name in known else "MISSED")
        out.append(f"    {state:10s} {count:9d}  {name}  ({path})")
        if not count and name in known:
            out.append(f"               {known[name]}")
    absent = []
    names = plan_names()
    if names is None:
        out.append("test plan: no Cover points section with named points found")
        absent.append("(test plan section)")
    else:
        for name in names:
            if not any(point == name or point.startswith(name + ".") for point, _ in covers):
                absent.append(name)
        for name in absent:
            out.append(f"    ABSENT {name}: named in the test plan, not in the coverage data")
    block_lines, block_branches = rows[-1][1]["lines"], rows[-1][1]["branches"]
    return (percent(*block_lines), percent(*block_branches), below, missed, absent)


def html(design, build_dir):
    folder = os.path.join(build_dir, "html")
    result = subprocess.run(["genhtml", "--quiet", "--branch-coverage", "--ignore-errors",
                             "unused,empty,source", "--output-directory", folder, design],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace")
    return folder if result.returncode == 0 else "not written: " + result.stdout[-200:]


# MAIN
def main():
    parser = argparse.ArgumentParser(
        description="Line, branch and cover-point coverage of the RTL over every test of "
        "dv/*/tests.list, from the passing runs only.",
        epilog="Each line of dv/coverage_exclusions.txt holds a path pattern, optionally "
        "followed by :first-last lines, and then the reason.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--reuse", action="store_true",
                        help="reuse models already built in the build folder")
    parser.add_argument("--report", default="", help="also write the report to this file")
    parser.add_argument("--summarize", default="",
                        help="only report on this merged data file of an earlier run")
    parser.add_argument("--skip", action="append", default=[],
                        help="leave this test out, which can only lower the figures")
    parser.add_argument("--skip-folder", action="append", default=[],
                        help="leave every test of this dv folder out")
    parser.add_argument("select", nargs="*")
    arguments = parser.parse_args()
    build_dir = os.path.abspath(arguments.build)
    os.makedirs(build_dir, exist_ok=True)
    started = time.time()

    if arguments.summarize:
        out = []
        design = design_tracefile(os.path.abspath(arguments.summarize), build_dir,
                                  read_exclusions())
        _, _, below, missed, absent = report(design, read_cover_points(arguments.summarize),
                                             build_dir, out)
        print("\n".join(out))
        sys.exit(0 if not below and not missed and not absent else 1)

    tests = read_tests(arguments.select)
    skipped = [test["name"] for test in tests if test["name"] in arguments.skip
               or test["folder"] in arguments.skip_folder]
    tests = [test for test in tests if test["name"] not in skipped]
    if not tests:
        sys.exit("no tests selected")
    known = read_known_failures()
    rules = read_exclusions()
    # Top-level testbenches first, because they take longest to build
    keys = sorted({build_key(test) for test in tests},
                  key=lambda key: (design_list(key[0]) is None, key))
    slots = Slots(build_dir, arguments.jobs)
    out = []

    states = {}
    results = []
    phase = dict(verilate=[None, None], compile=[None, None], run=[None, None])

    def mark(name, begin, end):
        first, last = phase[name]
        phase[name] = [begin if first is None else min(first, begin),
                       end if last is None else max(last, end)]

    # Every testbench is verilated first. Its C++ build and then its tests follow,
    # the top level ahead of the units and the longest tests of the last run first,
    # all through one pool of slots.
    # Run times of an earlier coverage run, or else of make test, order the queue
    durations_path = os.path.join(build_dir, "durations.json")
    durations = {}
    for path in (os.path.join(ROOT, "build", "test", "durations.json"), durations_path):
        if os.path.exists(path):
            with open(path) as handle:
                durations.update(json.load(handle))
    dispatcher = Dispatcher(slots)
    lock = threading.Lock()
    runs = []

    def rank(key):
        return 0 if design_list(key[0]) else 1

    def queue_runs(key):
        for test in tests:
            if build_key(test) == key:
                expected = durations.get(test["name"], 600.0 if rank(key) == 0 else 60.0)
                future = dispatcher.submit((2, -expected), run, test, states[key]["binary"],
                                           build_dir, arguments.timeout)
                with lock:
                    runs.append(future)

    def build_and_queue(key):
        token = slots.take()
        begin = time.time()
        try:
            state = compile_model(states[key], slots)
        finally:
            slots.give(token)
        with lock:
            mark("compile", begin, time.time())
        print(f"{'BUILT' if state['ok'] else 'BUILD ERROR':12s} {build_name(key):44s} "
              f"verilate {state['verilate']:6.1f} s, C++ {state['compile']:7.1f} s"
              + (f" ({len(state['large'])} large files at -O0)" if state["large"] else ""),
              flush=True)
        if state["ok"]:
            queue_runs(key)
        return state

    verilating = {}
    for key in keys:
        binary = os.path.join(build_dir, "models", build_name(key), "obj", "model")
        if arguments.reuse and os.path.exists(binary):
            states[key] = dict(ok=True, binary=binary, verilate=0.0, compile=0.0, large=[],
                               log=os.path.join(os.path.dirname(os.path.dirname(binary)),
                                                "build.log"))
        else:
            verilating[key] = (dispatcher.submit((rank(key), 0), verilate, key, build_dir),
                               time.time())
    for key, (future, begin) in verilating.items():
        states[key] = future.result()
        mark("verilate", begin, time.time())
        if not states[key]["ok"]:
            print(f"{'BUILD ERROR':12s} {build_name(key):44s} verilate "
                  f"{states[key]['verilate']:7.1f} s", flush=True)
    # At most two C++ builds run at once, in order, so that the top-level model's
    # make gets most of the slots. Each make holds one slot of its own and takes more
    # from the pool, and a third make would mostly hold slots idle.
    with concurrent.futures.ThreadPoolExecutor(2) as builders:
        compiling = []
        for key in keys:
            if key in verilating and states[key]["ok"]:
                compiling.append(builders.submit(build_and_queue, key))
            elif key not in verilating:
                queue_runs(key)
        for future in compiling:
            future.result()
    for future in list(runs):
        test, verdict, data, log_path, seconds = future.result()
        mark("run", *test["span"])
        results.append((test, verdict, data, log_path, seconds))
    durations.update({test["name"]: seconds for test, _, _, _, seconds in results})
    with open(durations_path, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    for test in tests:
        if not states[build_key(test)]["ok"]:
            results.append((test, "BUILD ERROR", "", states[build_key(test)]["log"], 0.0))

    # Merge the passing runs
    merge_started = time.time()
    passing = [data for _, verdict, data, _, _ in results if verdict == "PASS"]
    merged = os.path.join(build_dir, "merged.dat")
    if not passing:
        sys.exit("no test passed under Verilator, so there is no coverage to report")
    merge = subprocess.run(["verilator_coverage", "-write", merged] + passing,
                           cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if merge.returncode != 0 or not os.path.exists(merged):
        sys.exit("merging the coverage data failed:\n" + merge.stdout)

    # Report
    failed = [(test, verdict, log_path) for test, verdict, _, log_path, _ in results
              if verdict != "PASS"]
    unexpected = [item for item in failed if item[0]["name"] not in known]
    out.append(f"tests passing under Verilator: {len(passing)} of {len(tests)}")
    for folder in arguments.skip_folder:
        out.append(f"    not run, folder left out by --skip-folder: dv/{folder}")
    for name in skipped:
        out.append(f"    not run, left out: {name}")
    for test, verdict, log_path in sorted(failed, key=lambda item: item[0]["name"]):
        reason = (last_error(log_path) if verdict == "BUILD ERROR" else run_failure(log_path))
        listed = " (known failure)" if test["name"] in known else ""
        out.append(f"    {verdict:12s} {test['name']}{listed}: {reason}")
    for test in tests:
        if test["dropped"]:
            out.append(f"    options not applied under Verilator in {test['name']}: "
                       f"{' '.join(test['dropped'])}")
    if not any(design_list(key[0]) for key in keys):
        out.append("no top-level testbench selected, so files that no unit testbench builds "
                   "are missing from the totals")
    out.append("")
    design = design_tracefile(merged, build_dir, rules)
    line_percent, branch_percent, below, missed, absent = report(
        design, read_cover_points(merged), build_dir, out)
    out.append("")
    out.append(f"target {TARGET:.0f}% of lines and branches for the block and every unit: "
               f"block line {line_percent:.1f}%, branch {branch_percent:.1f}%"
               + (f", below target: {', '.join(below)}" if below else ""))
    out.append(f"lcov data of the design: {os.path.relpath(design, ROOT)}, uncovered lines "
               f"and branches: {html(design, build_dir)}")

    # Time spent
    merge_seconds = time.time() - merge_started
    out.append("")
    out.append(f"wall time with {arguments.jobs} jobs: {time.time() - started:.0f} s")
    cpu = dict(verilate=sum(state.get("verilate_cpu", 0.0) for state in states.values()),
               compile=sum(state.get("compile_cpu", 0.0) for state in states.values()),
               run=sum(test.get("cpu", 0.0) for test, _, _, _, _ in results))
    for name in ("verilate", "compile", "run"):
        first, last = phase[name]
        span = (last - first) if first is not None else 0.0
        out.append(f"    {name:9s} {span:7.0f} s from the first start to the last end, "
                   f"{cpu[name]:7.0f} CPU seconds")
    out.append(f"    {'merge':9s} {merge_seconds:7.0f} s")
    for key in keys:
        state = states[key]
        out.append(f"    {build_name(key):44s} verilate {state.get('verilate', 0.0):6.1f} s, "
                   f"C++ {state.get('compile', 0.0):7.1f} s ({state.get('compile_cpu', 0.0):.0f}"
                   " CPU seconds)")
    longest = sorted(results, key=lambda item: -item[4])[:5]
    out.append("    longest runs: " + ", ".join(f"{test['name']} {seconds:.0f} s"
                                                for test, _, _, _, seconds in longest))
    text = "\n".join(out)
    print(text)
    with open(arguments.report or os.path.join(build_dir, "report.txt"), "w") as handle:
        handle.write(text + "\n")
    ok = not below and not unexpected and not missed and not absent
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
