#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import glob
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

from build_folder import hold_build_folder

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PASS_MARK = "BNL_TEST_PASS"
CHECKERS = "rtl/bnl_checkers.f"
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
KNOWN_MISSES = os.path.join(ROOT, "dv", "coverage_known_misses.txt")
KNOWN_FAILURES = os.path.join(ROOT, "dv", "known_failures.list")
PLAN = os.path.join(ROOT, "doc", "verification.rst")
TARGET = 90.0
# Each test runs in its own folder, so a list line may not name one
OUTPUT_PLUSARGS = ("+bnl_out_dir=", "+pcap_dir=")

# Toggle coverage stays off, and DFG is off because it folds the wide SECDED
# decoders of the tables into one expression of over 100,000 lines, which the
# C++ compiler takes minutes over. The output is split into small files and
# functions so that make can compile them side by side.
VERILATOR_OPTIONS = ["--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
                     "--coverage-user", "-fno-dfg", "-Wno-fatal",
                     "--output-split", "20000", "--output-split-cfuncs", "2000"]
# The code that runs once at the start (constructors, coverage set-up and the
# first settle) is compiled without optimization.
CXX_OPTIMIZATION = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# The initial blocks of a testbench are coroutines, which Verilator cannot
# split, so a file well above the split size holds a test sequence. At -O1 the
# compiler takes about eight times as long over it, so it is compiled without
# optimization, which hardly slows the runs.
LARGE_FILE = 1_000_000

# Line and branch points are placed only in the design. Testbench and checker
# files keep their cover points and covergroups.
UNCOUNTED = ["dv/*", "rtl/*_checker.sv", "rtl/*_bind.sv", "rtl/common/bnl_reset_seen.sv"]


# LISTS
def entries(path, trailing_comments=False):
    """Lines of a list file without comment lines, each split into its first
    word and the rest."""
    if not os.path.exists(path):
        return []
    found = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = (line.split("#", 1)[0] if trailing_comments else line).strip()
            if line and not line.startswith("#"):
                first, _, rest = line.partition(" ")
                found.append((number, first, rest.strip()))
    return found


def read_tests(selection):
    tests = []
    for listing in sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.list"))):
        folder = os.path.basename(os.path.dirname(listing))
        for number, name, rest in entries(listing, trailing_comments=True):
            fields = rest.split()
            if len(fields) < 3:
                sys.exit(f"{listing}:{number}: expected name, file list, top and seed")
            if selection and not any(word in name for word in selection):
                continue
            file_list, top, seed = fields[:3]
            extra = fields[3:]
            if any(word.startswith(OUTPUT_PLUSARGS) for word in extra):
                sys.exit(f"{listing}:{number}: the runner sets the output folder of {name}")
            tests.append(dict(folder=folder, name=name, file_list=file_list, top=top, seed=seed,
                              plusargs=[arg for arg in extra if arg.startswith("+")],
                              random_start=any(arg.startswith("random_start=") for arg in extra),
                              dropped=[arg for arg in extra if not arg.startswith(("+",
                                                                                   "random_start=",
                                                                                   "run="))]))
    return tests


# EXCLUSIONS
Exclusion = collections.namedtuple("Exclusion", "pattern lines reason what")
END_KEYWORDS = {"function": "endfunction", "task": "endtask", "module": "endmodule"}
IDENTIFIER = r"[A-Za-z_][A-Za-z0-9_$]*"


def blanked_source(path):
    """Text of a source file with its comments and strings turned into spaces,
    so that offsets and line numbers stay those of the file."""
    with open(path, errors="replace") as handle:
        text = handle.read()
    return re.sub(r'//[^\n]*|/\*.*?\*/|"(?:[^"\\\n]|\\.)*"',
                  lambda match: re.sub(r"[^\n]", " ", match.group(0)), text, flags=re.S)


def declaration_spans(path, kind, name):
    """First and last lines of every declaration of this kind and name: from
    its keyword to its end keyword, or for a block from its begin to the end
    that closes it."""
    text = blanked_source(path)

    def line_of(offset):
        return text.count("\n", 0, offset) + 1

    spans = []
    if kind == "block":
        for match in re.finditer(rf"\bbegin\s*:\s*{re.escape(name)}\b", text):
            depth = 0
            for word in re.finditer(r"\b(begin|end)\b", text[match.start():]):
                depth += 1 if word.group(1) == "begin" else -1
                if depth == 0:
                    spans.append((line_of(match.start()), line_of(match.start() + word.start())))
                    break
        return spans
    for match in re.finditer(rf"\b{kind}\b", text):
        # Imported, exported and extern prototypes have no body
        before = re.findall(IDENTIFIER, text[max(0, match.start() - 40):match.start()])[-2:]
        if set(before) & {"import", "export", "extern", "pure"}:
            continue
        depth = 0
        for index in range(match.end(), len(text)):
            if text[index] == "[":
                depth += 1
            elif text[index] == "]":
                depth -= 1
            elif depth == 0 and text[index] in "(;#":
                break
        declared = re.search(rf"({IDENTIFIER})\s*$", text[match.end():index])
        if not declared or declared.group(1) != name:
            continue
        end = re.compile(rf"\b{END_KEYWORDS[kind]}\b").search(text, index)
        if not end:
            sys.exit(f"{path}: {kind} {name} has no {END_KEYWORDS[kind]}")
        spans.append((line_of(match.start()), line_of(end.start())))
    return spans


def read_exclusions():
    """Exclusions of dv/coverage_exclusions.txt, each line a target and its reason:
    PATTERN                  every file the pattern matches leaves the lcov data
    PATH:KIND:NAME           the function, task, module or named block of that name
    PATH:FIRST-LAST "TEXT"   a line range whose first line must still hold TEXT
    A declaration is looked up in the current source on every run and must be
    found exactly once, and a range whose first line has moved fails the run.
    Named and ranged lines get no coverage points in the model."""
    rules = []
    for number, target, rest in entries(EXCLUSIONS):
        where = f"{EXCLUSIONS}:{number}"
        path, _, place = target.partition(":")
        full = os.path.join(ROOT, path)
        if not place:
            if not rest:
                sys.exit(f"{where}: an exclusion needs a reason")
            if not glob.glob(full):
                sys.exit(f"{where}: {path} matches no file")
            rules.append(Exclusion(path, "", rest, "whole file"))
            continue
        if not os.path.isfile(full) or glob.has_magic(path):
            sys.exit(f"{where}: {path} is not a file, and a range or name needs one")
        named = re.fullmatch(rf"(function|task|module|block):({IDENTIFIER})", place)
        ranged = re.fullmatch(r"(\d+)(?:-(\d+))?", place)
        if named:
            kind, name = named.groups()
            spans = declaration_spans(full, kind, name)
            if len(spans) != 1:
                sys.exit(f"{where}: {kind} {name} found {len(spans)} times in {path}, "
                         "expected once")
            first, last = spans[0]
            reason, what = rest, f"{kind} {name}"
        elif ranged:
            quoted = re.fullmatch(r'"([^"]+)"\s*(.*)', rest)
            if not quoted:
                sys.exit(f'{where}: a line range needs the text of its first line in quotes')
            text, reason = quoted.groups()
            first = int(ranged.group(1))
            last = int(ranged.group(2) or first)
            with open(full, errors="replace") as handle:
                lines = handle.read().splitlines()
            if not 1 <= first <= last <= len(lines):
                sys.exit(f"{where}: lines {place} are not in {path}")
            if text not in lines[first - 1]:
                now = [str(index) for index, line in enumerate(lines, 1) if text in line]
                sys.exit(f"{where}: line {first} of {path} does not hold {text!r}"
                         + (f", which is now on line {', '.join(now)}" if now else ""))
            what = f"lines from {text!r}"
        else:
            sys.exit(f"{where}: expected PATTERN, PATH:KIND:NAME or PATH:FIRST-LAST")
        if not reason:
            sys.exit(f"{where}: an exclusion needs a reason")
        rules.append(Exclusion(path, f"{first}-{last}", reason, what))
    return rules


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
    return f"{folder}_{os.path.splitext(os.path.basename(file_list))[0]}_{top}"


def flatten_lists(arguments, seen):
    """Options and sources of nested file lists, each source file once, as every
    simulator reads a module once."""
    flat = []
    tokens = list(arguments)
    while tokens:
        token = tokens.pop(0)
        if token == "-f":
            with open(os.path.join(ROOT, tokens.pop(0))) as handle:
                nested = []
                for line in handle:
                    nested += line.split("//", 1)[0].split("#", 1)[0].split()
            flat += flatten_lists(nested, seen)
        elif token.startswith(("+", "-")):
            flat.append(token)
        elif token not in seen:
            seen.add(token)
            flat.append(token)
    return flat


def timed(command, cpu_file):
    """The command under /usr/bin/time, which writes its CPU seconds, children included."""
    return ["/usr/bin/time", "-f", "%U %S", "-o", cpu_file] + command


def cpu_seconds(cpu_file):
    with open(cpu_file) as handle:
        user, system = handle.read().split()[-2:]
    return float(user) + float(system)


def class_order(obj, top):
    """The model's fast classes with those of the files built without
    optimization last. The linker keeps the first copy of an inline library
    function that several objects hold, and the unoptimized copies of the
    queue and map functions made the runs a few percent slower."""
    with open(os.path.join(obj, f"V{top}_classes.mk")) as handle:
        match = re.search(r"^VM_CLASSES_FAST \+= \\\n((?:[ \t]+\S+ \\\n)*)", handle.read(), re.M)
    if not match:
        sys.exit(f"{obj}/V{top}_classes.mk: no list of fast classes")
    names = [line.strip(" \t\\") for line in match.group(1).splitlines()]
    large = {name for name in names if os.path.exists(os.path.join(obj, name + ".cpp"))
             and os.path.getsize(os.path.join(obj, name + ".cpp")) > LARGE_FILE}
    return [name for name in names if name not in large] + sorted(large)


def build(key, build_dir, jobs, rules):
    """Verilates one testbench and compiles its model with make -j."""
    folder, file_list, top = key
    model = os.path.join(build_dir, "models", build_name(key))
    obj = os.path.join(model, "obj")
    os.makedirs(model, exist_ok=True)
    design = design_list(folder)
    flat = flatten_lists((["-f", design, "-f", CHECKERS] if design else []) + ["-f", file_list],
                         set())
    with open(os.path.join(model, "sources.f"), "w") as handle:
        handle.write("\n".join(flat) + "\n")
    control = os.path.join(model, "coverage.vlt")
    with open(control, "w") as handle:
        handle.write("`verilator_config\n")
        for pattern in UNCOUNTED:
            handle.write(f'coverage_off -file "{pattern}"\n')
        for rule in rules:
            if rule.lines:
                handle.write(f'coverage_off -file "{rule.pattern}" -lines {rule.lines}\n')
    state = dict(key=key, log=os.path.join(model, "build.log"), binary=os.path.join(obj, "model"),
                 jobs=jobs)

    # Every model is built with the same options, so the Verilator runtime of the
    # first is copied into the others. The copies are newer than the makefiles,
    # so make keeps them.
    runtime = os.path.join(build_dir, "runtime")
    os.makedirs(runtime, exist_ok=True)
    steps = [("verilate", ROOT, ["verilator"] + VERILATOR_OPTIONS +
              [control, "-f", os.path.join(model, "sources.f"), "--top-module", top,
               "-Mdir", obj, "-o", "model"]),
             ("compile", obj, ["make", "-j", str(jobs), "-f", f"V{top}.mk", "-f", "large.mk"]
              + CXX_OPTIMIZATION)]
    with open(state["log"], "w") as log:
        for step, folder, command in steps:
            if step == "compile":
                command = command + [f"VM_CLASSES_FAST={' '.join(class_order(obj, top))}"]
            started = time.time()
            cpu_file = os.path.join(model, f"{step}.cpu")
            log.write(" ".join(command) + "\n")
            log.flush()
            result = subprocess.run(timed(command, cpu_file), cwd=folder, stdout=log,
                                    stderr=subprocess.STDOUT)
            state[step] = time.time() - started
            state[step + "_cpu"] = cpu_seconds(cpu_file)
            if result.returncode != 0:
                state["ok"] = False
                return state
            if step == "verilate":
                for name in glob.glob(os.path.join(runtime, "*.o")):
                    shutil.copy(name, obj)
                # The precompiled header is built optimized and does not match
                with open(os.path.join(obj, "large.mk"), "w") as handle:
                    for name in glob.glob(os.path.join(obj, "*.cpp")):
                        if os.path.getsize(name) > LARGE_FILE:
                            target = os.path.basename(name)[:-4] + ".o"
                            handle.write(f"{target}: override OPT_FAST = -O0\n"
                                         f"{target}: override OPT_SLOW = -O0\n"
                                         f"{target}: override VK_PCH_I_FAST = -include $(VK_PCH_H)\n"
                                         f"{target}: override VK_PCH_I_SLOW = -include $(VK_PCH_H)\n")
    for name in glob.glob(os.path.join(obj, "verilated*.o")):
        if not os.path.exists(os.path.join(runtime, os.path.basename(name))):
            shutil.copy(name, runtime)
    state["ok"] = os.path.exists(state["binary"])
    return state


def first_line(log_path, marks, skip=0):
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()[skip:]
    hits = [line for line in lines if any(mark in line for mark in marks)]
    return (hits or lines[-1:] or ["empty log"])[0].strip()[:160]


# RUNS
def run(test, binary, build_dir, timeout):
    folder = os.path.join(build_dir, "runs", test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    data = os.path.join(folder, "coverage.dat")
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}",
               f"+bnl_out_dir={folder}"] + test["plusargs"]
    # Verilator cannot draw the state of one module alone, so a random start
    # draws every variable of the model, testbench included, from the test's seed.
    if test["random_start"]:
        command.append("+verilator+rand+reset+2")
    started = time.time()
    cpu_file = os.path.join(folder, "run.cpu")
    # The test runs in a session of its own, so that a time-out stops the model
    # and not only the timing wrapper.
    process = subprocess.Popen(timed(command, cpu_file), cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        verdict = None
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        output += f"\nwall-clock limit of {timeout} s reached\n"
        verdict = "TIMEOUT"
    seconds = time.time() - started
    log_path = os.path.join(folder, "run.log")
    with open(log_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    if verdict is None:
        passed = process.returncode == 0 and PASS_MARK in output.splitlines()
        verdict = "PASS" if passed else "FAIL"
    if verdict == "PASS" and not os.path.exists(data):
        verdict = "NO DATA"
    cpu = cpu_seconds(cpu_file) if os.path.exists(cpu_file) else 0.0
    print(f"{verdict:12s} {test['name']:44s} {seconds:7.1f} s", flush=True)
    return dict(test=test, verdict=verdict, data=data, log=log_path, seconds=seconds, cpu=cpu)


# COVERAGE DATA
def read_cover_points(path):
    """Named cover points and covergroup bins of the merged data, summed over
    instances. verilator_coverage writes them into the lcov data by line only,
    so their names are read from Verilator's own records."""
    covers = collections.Counter()
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C "):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                sys.exit(f"{path}: unreadable coverage line: {line[:80]!r}")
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


def command_output(command):
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace")
    if result.returncode != 0:
        sys.exit(f"{' '.join(command)} failed:\n{result.stdout}")
    return result.stdout


def lcov(*words):
    quiet = [] if "--summary" in words else ["--quiet"]
    return command_output(["lcov"] + quiet + ["--branch-coverage", "--ignore-errors",
                                              "unused,empty"] + list(words))


def design_tracefile(merged, build_dir, rules):
    """lcov data of the design files, with the excluded files removed."""
    info = os.path.join(build_dir, "merged.info")
    command_output(["verilator_coverage", "-write-info", info, merged])
    design = os.path.join(build_dir, "design.info")
    # Verilator names the files relative to the repository
    lcov("--extract", info, "*rtl/*", "--output-file", design)
    removed = ["*" + rule.pattern for rule in rules if not rule.lines]
    if removed:
        lcov("--remove", design, *removed, "--output-file", design)
    return design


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


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def plan_names():
    """Cover point names given in the test plan's Cover points section."""
    with open(PLAN) as handle:
        text = handle.read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=]+\n)", text, re.M | re.S)
    if not match:
        return None
    return sorted(set(re.findall(r"``((?:c|cg)_[A-Za-z0-9_.]+)``", match.group(1))))


def report(design, covers, build_dir, out):
    """Appends the figures to out. Returns the units under the floor, the
    missed cover points and the plan's names absent from the data."""
    units = set()
    with open(design) as handle:
        for line in handle:
            if line.startswith("SF:"):
                parts = os.path.relpath(os.path.join(ROOT, line[3:].strip()), ROOT).split("/")
                units.add(parts[1] if len(parts) > 2 else parts[0])
    units = sorted(units)
    rows = []
    for unit in units:
        unit_file = os.path.join(build_dir, "units", unit + ".info")
        os.makedirs(os.path.dirname(unit_file), exist_ok=True)
        lcov("--extract", design, f"*rtl/{unit}/*", "--output-file", unit_file)
        rows.append((unit, summary(unit_file)))
    rows.append(("block", summary(design)))
    below = []
    out.append(f"{'unit':10s} {'lines':>15s} {'line %':>7s} {'branches':>15s} {'branch %':>8s}")
    for unit, figures in rows:
        (lines_hit, lines), (branches_hit, branches) = figures["lines"], figures["branches"]
        low = min(percent(lines_hit, lines), percent(branches_hit, branches)) < TARGET
        if low:
            below.append(unit)
        out.append(f"{unit:10s} {lines_hit:7d}/{lines:<7d} {percent(lines_hit, lines):6.1f}% "
                   f"{branches_hit:7d}/{branches:<7d} {percent(branches_hit, branches):7.1f}%"
                   + ("  below target" if low else ""))
    out.append("")
    out.append(f"target {TARGET:g}% of lines and branches for the block and every unit"
               + (f", below target: {', '.join(below)}" if below else ", met"))

    # A miss in the known-misses list is reported and does not fail the run
    known = {name: reason for _, name, reason in entries(KNOWN_MISSES)}
    missed_all = sorted(key for key, count in covers.items() if count == 0)
    missed = [key for key in missed_all if key[0] not in known]
    out.append(f"cover points hit: {len(covers) - len(missed_all)} of {len(covers)}"
               + (f", {len(missed_all) - len(missed)} known misses" if missed_all != missed
                  else ""))
    for (name, path), count in sorted(covers.items()):
        state = "hit" if count else ("KNOWN MISS" if name in known else "MISSED")
        out.append(f"    {state:10s} {count:9d}  {name}  ({path})"
                   + (f"\n               {known[name]}" if not count and name in known else ""))
    names = plan_names()
    if names is None:
        out.append("test plan: no Cover points section with named points found")
        absent = ["(test plan section)"]
    else:
        absent = [name for name in names
                  if not any(point == name or point.startswith(name + ".") for point, _ in covers)]
    for name in absent:
        out.append(f"    ABSENT {name}: named in the test plan, not in the coverage data")
    return below, missed, absent


# MAIN
def main():
    parser = argparse.ArgumentParser(
        description="Line, branch and cover-point coverage of the RTL over the tests of "
        "dv/*/tests.list, or of those a --tests-file names, from the passing runs only.",
        epilog="Each line of dv/coverage_exclusions.txt holds a path pattern, or a path "
        "followed by :function:NAME (or task, module, block), or by :first-last and the "
        "quoted text of the first line, and then the reason.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--summarize", default="",
                        help="only report on this merged data file of an earlier run")
    parser.add_argument("--skip", action="append", default=[],
                        help="leave this test out, which can only lower the figures")
    parser.add_argument("--skip-folder", action="append", default=[],
                        help="leave every test of this dv folder out")
    parser.add_argument("--tests-file", action="append", default=[],
                        help="run only the tests named in these lists, each of which must be in a "
                        "tests.list (dv/coverage_tests.list, written by coverage_pick.py, and "
                        "dv/coverage_tests_added.list)")
    parser.add_argument("--known-failure", action="append", default=[],
                        help="report this test's failure under Verilator without failing the run")
    parser.add_argument("--seed", default="",
                        help="run every selected test on this seed instead of its list line's")
    parser.add_argument("select", nargs="*")
    arguments = parser.parse_args()
    build_dir = os.path.abspath(arguments.build)
    os.makedirs(build_dir, exist_ok=True)
    folder_lock = hold_build_folder(build_dir, "coverage")  # held until the run ends
    started = time.time()
    rules = read_exclusions()
    out = []

    if arguments.summarize:
        below, missed, absent = report(design_tracefile(os.path.abspath(arguments.summarize),
                                                        build_dir, rules),
                                       read_cover_points(arguments.summarize), build_dir, out)
        print("\n".join(out))
        sys.exit(0 if not below and not missed and not absent else 1)

    tests = read_tests(arguments.select)
    skipped = [test["name"] for test in tests if test["name"] in arguments.skip
               or test["folder"] in arguments.skip_folder]
    listed = len(tests)
    if arguments.tests_file:
        # A name of the list that is gone from tests.list or left out by the
        # skip options is an error, as the list would no longer reach its figures.
        lists = " and ".join(arguments.tests_file)
        names = []
        for path in arguments.tests_file:
            found = [name for _, name, _ in entries(path, trailing_comments=True)]
            if not found:
                sys.exit(f"{path}: no tests")
            names += found
        known_names = {test["name"] for test in read_tests([])}
        absent = sorted(set(names) - known_names)
        if absent:
            sys.exit(f"{lists}: not in any tests.list: {', '.join(absent)}")
        conflicts = sorted(set(names) & set(skipped))
        if conflicts:
            sys.exit(f"{lists}: left out by the skip options: "
                     f"{', '.join(conflicts)}")
        if len(set(names)) != len(names):
            sys.exit(f"{lists}: a test is named twice")
        tests = [test for test in tests if test["name"] in set(names)]
    tests = [test for test in tests if test["name"] not in skipped]
    if not tests:
        sys.exit("no tests selected")
    if arguments.seed:
        if not arguments.seed.isdigit():
            sys.exit(f"--seed {arguments.seed}: expected a decimal number")
        for test in tests:
            test["seed"] = arguments.seed
    known = {name for _, name, _ in entries(KNOWN_FAILURES)} | set(arguments.known_failure)

    # Models are built one at a time, top level first. The tests of a model
    # start as soon as it is built, longest of the last run first, and a later
    # build gets only the jobs that no test holds, at least one.
    durations_path = os.path.join(build_dir, "durations.json")
    durations = {}
    for path in (os.path.join(ROOT, "build", "test", "durations.json"), durations_path):
        if os.path.exists(path):
            with open(path) as handle:
                durations.update(json.load(handle))
    keys = sorted({build_key(test) for test in tests},
                  key=lambda key: (design_list(key[0]) is None, key))
    states = {}
    runs = []
    pending = []
    lock = threading.Condition()
    building = [True]
    busy = [0]

    def builder():
        try:
            for key in keys:
                with lock:
                    jobs = max(1, arguments.jobs - busy[0])
                state = build(key, build_dir, jobs, rules)
                print(f"{'BUILT' if state['ok'] else 'BUILD ERROR':12s} {build_name(key):44s} "
                      f"verilate {state.get('verilate', 0):6.1f} s, "
                      f"C++ {state.get('compile', 0):7.1f} s", flush=True)
                with lock:
                    states[key] = state
                    if state["ok"]:
                        pending.extend(test for test in tests if build_key(test) == key)
                        pending.sort(key=lambda test: durations.get(
                            test["name"], 600.0 if design_list(test["folder"]) else 60.0))
                    lock.notify_all()
        finally:
            with lock:
                building[0] = False
                lock.notify_all()

    def worker():
        while True:
            with lock:
                while not pending and building[0]:
                    lock.wait()
                if not pending:
                    return
                test = pending.pop()
                busy[0] += 1
            try:
                result = run(test, states[build_key(test)]["binary"], build_dir,
                             arguments.timeout)
            except Exception as error:  # counted as a failed run
                log = os.path.join(build_dir, "runs", test["name"] + ".error")
                os.makedirs(os.path.dirname(log), exist_ok=True)
                with open(log, "w") as handle:
                    handle.write(f"\n%Error: the run could not be taken: {error!r}\n")
                result = dict(test=test, verdict="ERROR", data="", log=log, seconds=0.0, cpu=0.0)
            with lock:
                runs.append(result)
                busy[0] -= 1

    threads = [threading.Thread(target=builder)]
    threads += [threading.Thread(target=worker) for _ in range(arguments.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    durations.update({result["test"]["name"]: result["seconds"] for result in runs})
    with open(durations_path, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    results = list(runs)
    for test in tests:
        if not states[build_key(test)]["ok"]:
            results.append(dict(test=test, verdict="BUILD ERROR", data="", seconds=0.0, cpu=0.0,
                                log=states[build_key(test)]["log"]))

    # Merge the passing runs
    passing = [result["data"] for result in results if result["verdict"] == "PASS"]
    if not passing:
        sys.exit("no test passed under Verilator, so there is no coverage to report")
    merged = os.path.join(build_dir, "merged.dat")
    command_output(["verilator_coverage", "-write", merged] + passing)

    # Report
    failed = [result for result in results if result["verdict"] != "PASS"]
    unexpected = [result for result in failed if result["test"]["name"] not in known]
    out.append(f"tests passing under Verilator: {len(passing)} of {len(tests)}")
    if arguments.tests_file:
        listing = " and ".join(os.path.relpath(os.path.abspath(path), ROOT)
                               for path in arguments.tests_file)
        out.append(f"    the tests of {listing}, {len(tests)} of the {listed} tests of "
                   f"dv/*/tests.list, which make test runs")
    if arguments.seed:
        out.append(f"    every test on seed {arguments.seed} in place of its list line's")
    for folder in arguments.skip_folder:
        out.append(f"    not run, folder left out by --skip-folder: dv/{folder}")
    for name in skipped:
        out.append(f"    not run, left out: {name}")
    for result in sorted(failed, key=lambda result: result["test"]["name"]):
        if result["verdict"] == "BUILD ERROR":
            reason = first_line(result["log"], ("%Error", "error:"))
        else:
            reason = first_line(result["log"], ("%Error", "%Fatal", "Assertion failed",
                                                "wall-clock", "Segmentation", "Aborted"), 1)
        listed = " (known failure)" if result["test"]["name"] in known else ""
        out.append(f"    {result['verdict']:12s} {result['test']['name']}{listed}: {reason}")
    for test in tests:
        if test["dropped"]:
            out.append(f"    options not applied under Verilator in {test['name']}: "
                       f"{' '.join(test['dropped'])}")
    if not any(design_list(key[0]) for key in keys):
        out.append("no top-level testbench selected, so files that no unit testbench builds "
                   "are missing from the totals")
    out.append("")
    design = design_tracefile(merged, build_dir, rules)
    below, missed, absent = report(design, read_cover_points(merged), build_dir, out)
    html = os.path.join(build_dir, "html")
    subprocess.run(["genhtml", "--quiet", "--branch-coverage", "--ignore-errors",
                    "unused,empty,source", "--output-directory", html, design], cwd=ROOT,
                   stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    out.append(f"lcov data of the design: {os.path.relpath(design, ROOT)}, uncovered lines "
               f"and branches: {os.path.relpath(html, ROOT)}")
    out.append("excluded from lines and branches, as found in this run's source:")
    for rule in rules:
        out.append(f"    {rule.pattern + (':' + rule.lines if rule.lines else ''):40s} {rule.what}")

    # Time spent
    out.append("")
    out.append(f"wall time with {arguments.jobs} jobs: {time.time() - started:.0f} s")
    for key in keys:
        state = states[key]
        out.append(f"    {build_name(key):44s} verilate {state.get('verilate', 0):6.1f} s "
                   f"({state.get('verilate_cpu', 0):.0f} CPU s), C++ {state.get('compile', 0):7.1f}"
                   f" s ({state.get('compile_cpu', 0):.0f} CPU s, {state['jobs']} jobs)")
    out.append(f"    CPU seconds: verilate "
               f"{sum(state.get('verilate_cpu', 0) for state in states.values()):.0f}, C++ "
               f"{sum(state.get('compile_cpu', 0) for state in states.values()):.0f}, runs "
               f"{sum(result['cpu'] for result in results):.0f}")
    longest = sorted(results, key=lambda result: -result["seconds"])[:5]
    out.append("    longest runs: " + ", ".join(f"{result['test']['name']} "
                                                f"{result['seconds']:.0f} s" for result in longest))
    text = "\n".join(out)
    print(text)
    with open(os.path.join(build_dir, "report.txt"), "w") as handle:
        handle.write(text + "\n")
    sys.exit(0 if not below and not unexpected and not missed and not absent else 1)


if __name__ == "__main__":
    main()
