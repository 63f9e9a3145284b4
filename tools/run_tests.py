#!/usr/bin/env python3
"""Run the lines of dv/*/tests.list and dv/*/tests_long.list on the simulator and summarize."""
import argparse
import glob
import json
import os
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
from build_folder import hold_build_folder  # noqa: E402
PASS_MARK = "BNL_TEST_PASS"
# The runner gives each test its own output folder, so a list line may not name one
OUTPUT_PLUSARGS = ("+bnl_out_dir=", "+pcap_dir=")
COVERAGE_LISTS = ("dv/coverage_tests.list", "dv/coverage_tests_added.list")
REGRESS_MARK = "run=regress"


def top_level_sources(unit):
    """A top-level folder's name picks its build: dv/top runs rtl/build/default.f and
    dv/top_NAME runs rtl/build/NAME.f, each with the bound checkers."""
    if unit == "top":
        build = "default"
    elif unit.startswith("top_"):
        build = unit[len("top_"):]
    else:
        return []
    build_list = os.path.join("rtl", "build", build + ".f")
    if not os.path.exists(os.path.join(ROOT, build_list)):
        sys.exit(f"dv/{unit}: no build list {build_list}")
    return ["-f", build_list, "-f", "rtl/bnl_checkers.f"]


def read_names(path):
    names = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if fields:
                    names.add(fields[0])
    return names


def read_lines(list_name, units):
    """Every line of the named lists as a test. A line is NAME FILE_LIST TOP SEED and
    then words of three kinds: +PLUSARG, random_start=MODULE and the mark
    run=regress, which leaves the line out of make test. Any other word, a seed
    that is not a number, a missing file list or a name used twice stops the run."""
    tests = []
    seen = {}
    for listing in sorted(glob.glob(os.path.join(ROOT, "dv", "*", list_name))):
        unit = os.path.basename(os.path.dirname(listing))
        if units and unit not in units:
            continue
        top_level_sources(unit)
        where = os.path.relpath(listing, ROOT)
        with open(listing) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = line.split()
                if len(fields) < 4:
                    sys.exit(f"{where}:{number}: expected name, file list, top and seed")
                name, file_list, top, seed = fields[:4]
                if any(word.startswith(OUTPUT_PLUSARGS) for word in fields[4:]):
                    sys.exit(f"{where}:{number}: the runner sets the output folder of {name}")
                if not seed.isdigit():
                    sys.exit(f"{where}:{number}: seed {seed} is not a decimal number")
                if not os.path.exists(os.path.join(ROOT, file_list)):
                    sys.exit(f"{where}:{number}: no file list {file_list}")
                if name in seen:
                    sys.exit(f"{where}:{number}: {name} is also on {seen[name]}")
                seen[name] = f"{where}:{number}"
                words = fields[4:]
                for word in words:
                    if not (word.startswith("+") or word.startswith("random_start=")
                            or word == REGRESS_MARK):
                        sys.exit(f"{where}:{number}: {word} is neither a plusarg, "
                                 f"random_start=MODULE nor {REGRESS_MARK}")
                marks = words.count(REGRESS_MARK)
                if marks > 1:
                    sys.exit(f"{where}:{number}: {REGRESS_MARK} given twice")
                if marks and list_name != "tests.list":
                    sys.exit(f"{where}:{number}: {REGRESS_MARK} in a list that make test "
                             "never reads")
                tests.append(dict(unit=unit, name=name, file_list=file_list, top=top,
                                  seed=seed, regress=bool(marks), where=f"{where}:{number}",
                                  plusargs=[word for word in words if word != REGRESS_MARK]))
    return tests


def read_tests(selection, units, scope):
    """The lines that a run takes. Named tests are taken from every line of
    tests.list, marked or not, and of tests_long.list in the long scopes. The
    selection of make test leaves out the marked lines, and make regress takes
    every line of both lists."""
    if scope == "long":
        tests = read_lines("tests_long.list", units)
    elif scope == "regress":
        tests = read_lines("tests.list", units)
        names = {test["name"]: test["where"] for test in tests}
        for test in read_lines("tests_long.list", units):
            if test["name"] in names:
                sys.exit(f"{test['where']}: {test['name']} is also on {names[test['name']]}")
            tests.append(test)
    else:
        tests = read_lines("tests.list", units)
    if selection:
        known = {test["name"] for test in tests}
        missing = [name for name in selection if name not in known]
        if missing:
            sys.exit(f"not on any list of this run: {', '.join(missing)}")
        return [test for test in tests if test["name"] in selection]

    # Every test of the coverage run stays in the selection
    if scope == "selection":
        coverage_names = set()
        for path in COVERAGE_LISTS:
            coverage_names |= read_names(os.path.join(ROOT, path))
        marked = sorted(test["where"] + " " + test["name"] for test in tests
                        if test["regress"] and test["name"] in coverage_names)
        if marked:
            sys.exit("marked " + REGRESS_MARK + " but run by make coverage: " + ", ".join(marked))
        tests = [test for test in tests if not test["regress"]]
    return tests


def read_known_failures():
    known = {}
    path = os.path.join(ROOT, "dv", "known_failures.list")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def simulator_words(test):
    """Plusargs pass as they are. random_start=MODULE starts that module's state
    from random two-state values drawn from the test's seed."""
    words = []
    for word in test["plusargs"]:
        if word.startswith("random_start="):
            words += ["--two-state=random:" + test["seed"], "--two-state-module",
                      word.split("=", 1)[1]]
        else:
            words.append(word)
    return words


def sources_of(test):
    sources = top_level_sources(test["unit"])
    return sources + ["-f", test["file_list"], "--top", test["top"]]


def build_words(test):
    """Options that change the compiled model. Tests that share them share one
    build in the cache. The random start state is drawn when the run starts and
    the model is the same, so random_start tests wait for the first build like
    any other."""
    words = simulator_words(test)
    run_only = set()
    for number, word in enumerate(words):
        if word.startswith("--two-state=random:"):
            run_only.add(number)
        elif word == "--two-state-module":
            run_only.update((number, number + 1))
    return [word for number, word in enumerate(words)
            if not word.startswith("+") and number not in run_only]


def run_one(test, build_dir, timeout, elab_first, options):
    """Runs one test in its own folder, BUILD/runs/NAME, which holds its log and
    egress pcaps and is emptied first."""
    folder = os.path.join(build_dir, "runs", test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    log_path = os.path.join(folder, "run.log")
    sources = sources_of(test)
    started = time.time()
    if elab_first and test.get("first"):
        elab = subprocess.run(["poppy", "elab"] + options + sources, cwd=ROOT,
                              stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, errors="replace")
        if elab.returncode != 0:
            with open(log_path, "w") as handle:
                handle.write(elab.stdout)
            return test["name"], "BUILD ERROR", time.time() - started, log_path, [], 0.0
    command = ["poppy", "sim"] + options + sources + ["--seed", test["seed"]]
    command += ["+bnl_out_dir=" + folder] + simulator_words(test)
    code, cpu_seconds = simulate(command, log_path, timeout)
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    if code is None:
        with open(log_path, "a") as handle:
            handle.write(f"\nwall-clock limit of {timeout} s reached\n")
        return test["name"], "TIMEOUT", time.time() - started, log_path, [], cpu_seconds
    passed = code == 0 and any(line.strip() == PASS_MARK for line in output.splitlines())
    measures = [line.strip() for line in output.splitlines() if line.startswith("BNL_MEASURE")]
    return (test["name"], "PASS" if passed else "FAIL", time.time() - started, log_path, measures,
            cpu_seconds)


def simulate(command, log_path, timeout):
    """Runs the simulator into the log and returns its exit code, or None when
    the wall-clock limit ended it, with the CPU seconds it and its builds used."""
    guard = threading.Lock()
    state = {"ended": False, "stopped": False}

    # The simulator is killed by its pid only while it is not yet reaped.
    def stop():
        with guard:
            if not state["ended"]:
                state["stopped"] = True
                os.kill(process.pid, signal.SIGKILL)

    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        with guard:
            state["ended"] = True
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu_seconds = usage.ru_utime + usage.ru_stime
    return (None if state["stopped"] else process.returncode), cpu_seconds


class Scheduler:
    """Runs tests on a fixed number of jobs, longest expected first. One test of
    each build runs first, alone, one build after another, so that the simulator
    builds the model and its linked form in its cache with no other run beside it.
    The other tests then run on every job and take the model from there."""

    def __init__(self, tests, jobs, expected, run, report, stop_on_fail, cache):
        self.lock = threading.Condition()
        self.ready = []
        self.running = 0
        self.stopped = False
        self.expected = expected
        self.run = run
        self.report = report
        self.stop_on_fail = stop_on_fail
        self.cache = cache
        self.not_run = []
        self.order = {test["name"]: number for number, test in enumerate(tests)}
        self.builds = {}
        for test in tests:
            self.builds.setdefault(build_key(test), []).append(test)
        self.jobs = jobs
        self.unlinked = []

    def first_of(self, group):
        """The test that builds a model: the first in order with --stop-on-fail,
        otherwise the shortest expected."""
        if self.stop_on_fail:
            return min(group, key=lambda test: self.order[test["name"]])
        return min(group, key=lambda test: (self.expected(test), self.order[test["name"]]))

    def pick(self):
        if self.stop_on_fail:
            return min(self.ready, key=lambda test: self.order[test["name"]])
        return max(self.ready, key=lambda test: self.expected(test))

    def build_alone(self):
        firsts = [self.first_of(group) for group in self.builds.values()]
        firsts.sort(key=lambda test: self.order[test["name"]])

        # One job runs every test alone and keeps the order of --stop-on-fail
        if self.jobs == 1:
            for test in firsts:
                test["first"] = True
            self.ready = [test for group in self.builds.values() for test in group]
            return

        for test in firsts:
            test["first"] = True
            before = cache_state(self.cache)
            result = self.run(test)
            after = cache_state(self.cache)
            touched = sorted({name.rsplit(".", 1)[0] for name in after
                              if after[name] != before.get(name)})
            for entry in touched:
                if entry + ".link" not in after:
                    self.unlinked.append((entry, test["name"]))
            self.report(result)
            if result[1] in ("FAIL", "BUILD ERROR") and self.stop_on_fail:
                self.stopped = True
                self.not_run = [other for group in self.builds.values() for other in group
                                if other is not test and not other.get("done")]
                return
            test["done"] = True
        self.ready = [test for group in self.builds.values() for test in group
                      if not test.get("done")]
        if self.stop_on_fail:
            self.ready.sort(key=lambda test: self.order[test["name"]])

    def work(self):
        while True:
            with self.lock:
                if self.stopped or not self.ready:
                    return
                test = self.pick()
                self.ready.remove(test)
                self.running += 1
            result = self.run(test)
            with self.lock:
                self.running -= 1
                if result[1] in ("FAIL", "BUILD ERROR") and self.stop_on_fail:
                    self.stopped = True
                    self.not_run = list(self.ready)
                self.report(result)
                self.note_markers(test)

    def note_markers(self, test):
        """Names each slow-form marker that appeared while the test ran. The
        simulator writes it as a run ends, so the test named is that run or one
        that ran beside it."""
        markers = {name for name in cache_state(self.cache) if name.endswith(".slow")}
        for name in sorted(markers - self.markers):
            print(f"simulator cache: {name[:-len('.slow')]} got its slow-form marker by the "
                  f"end of {test['name']}", flush=True)
        self.markers = markers

    def start(self):
        self.build_alone()
        self.markers = {name for name in cache_state(self.cache) if name.endswith(".slow")}
        workers = [threading.Thread(target=self.work) for _ in range(self.jobs)]
        for worker in workers:
            worker.start()
        for worker in workers:
            worker.join()


def cache_state(cache):
    """Names and modification times of the simulator's cache files."""
    if not os.path.isdir(cache):
        return {}
    state = {}
    for name in os.listdir(cache):
        try:
            state[name] = os.stat(os.path.join(cache, name)).st_mtime_ns
        except FileNotFoundError:
            pass
    return state


def build_key(test):
    return tuple(sources_of(test) + build_words(test))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--list", default="", help="comma-separated dv folders to run")
    parser.add_argument("--long", action="store_true",
                        help="run the lines of dv/*/tests_long.list instead of tests.list")
    parser.add_argument("--all", action="store_true",
                        help="run every line of dv/*/tests.list, those marked run=regress "
                        "included")
    parser.add_argument("--regress", action="store_true",
                        help="run every line of dv/*/tests.list and dv/*/tests_long.list")
    parser.add_argument("--elab-first", action="store_true",
                        help="elaborate each build before its first test and report build "
                        "errors apart")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="run the tests in the order given and stop at the first that "
                        "fails or does not build")
    parser.add_argument("--stop-at-error", action="store_true",
                        help="end each simulation at its first error, as a failing test "
                        "is then decided")
    parser.add_argument("--threads", type=int, default=1,
                        help="simulator threads per test; one, as the jobs fill the cores")
    parser.add_argument("--cache", default="",
                        help="simulator cache folder, default BUILD/cache")
    parser.add_argument("--seed", default="",
                        help="run every selected test on this seed instead of its list line's")
    parser.add_argument("--seconds", default=os.path.join(ROOT, "dv", "test_seconds.json"),
                        help="CPU seconds per test of an earlier run, to order the queue where "
                        "the build folder holds no times")
    parser.add_argument("select", nargs="*")
    arguments = parser.parse_args()

    arguments.build = os.path.abspath(arguments.build)
    os.makedirs(arguments.build, exist_ok=True)
    folder_lock = hold_build_folder(arguments.build, "runner")  # held until the run ends
    units = [unit for unit in arguments.list.split(",") if unit]
    scope = "regress" if arguments.regress else "long" if arguments.long else (
        "all" if arguments.all else "selection")
    tests = read_tests(arguments.select, units, scope)
    known = read_known_failures()
    if not tests:
        sys.exit("no tests selected")
    if arguments.seed:
        if not arguments.seed.isdigit():
            sys.exit(f"--seed {arguments.seed}: expected a decimal number")
        for test in tests:
            test["seed"] = arguments.seed
    if arguments.stop_on_fail:
        position = {name: number for number, name in enumerate(arguments.select)}
        tests.sort(key=lambda test: position.get(test["name"], len(position)))
    cache = os.path.abspath(arguments.cache or os.path.join(arguments.build, "cache"))
    options = ["--threads", str(arguments.threads), "--build-threads", str(arguments.threads),
               "--cache", cache]
    if arguments.stop_at_error:
        options += ["--stop-after-errors", "1"]

    # Run times of earlier runs in this build folder order the queue
    durations_path = os.path.join(arguments.build, "durations.json")
    durations = {}
    if os.path.exists(durations_path):
        with open(durations_path) as handle:
            durations = json.load(handle)

    # CPU seconds of a full run, kept in dv/test_seconds.json, order a fresh build folder
    seconds = {}
    if os.path.exists(arguments.seconds):
        with open(arguments.seconds) as handle:
            seconds = {name: value for name, value in json.load(handle).items()
                       if not name.startswith("_")}

    # Without times, a test that sets its length is taken to be long
    def expected(test):
        guess = 120.0 if test["unit"].startswith("top") else 20.0
        if any(word.startswith(("+frames=", "+max_cycles=")) for word in test["plusargs"]):
            guess *= 4
        return durations.get(test["name"], seconds.get(test["name"], guess))

    results = []
    cpu_times = {}
    totals = {"wall": 0.0, "cpu": 0.0}

    def run(test):
        return run_one(test, arguments.build, arguments.timeout, arguments.elab_first, options)

    def report(result):
        name, verdict, seconds, log_path, measures, cpu_seconds = result
        passed = verdict == "PASS"
        if passed:
            state = "PASS" if name not in known else "PASS (listed as known failure)"
        elif name in known:
            state = "KNOWN FAILURE"
        else:
            state = verdict
        print(f"{state:14s} {name:40s} {seconds:7.1f} s {cpu_seconds:7.1f} s CPU  "
              f"{os.path.relpath(log_path, ROOT)}", flush=True)
        for measure in measures:
            print(f"    {measure}", flush=True)
        results.append((name, passed))
        if verdict in ("PASS", "FAIL"):
            durations[name] = round(seconds, 1)
            cpu_times[name] = round(cpu_seconds, 1)
        totals["wall"] += seconds
        totals["cpu"] += cpu_seconds

    scheduler = Scheduler(tests, arguments.jobs, expected, run, report,
                          arguments.stop_on_fail, cache)
    started = time.time()
    scheduler.start()
    elapsed = time.time() - started
    with open(durations_path, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    with open(os.path.join(arguments.build, "cpu_seconds.json"), "w") as handle:
        json.dump(cpu_times, handle, indent=1, sort_keys=True)

    # BUILD CHECK
    for entry, name in scheduler.unlinked:
        print(f"simulator cache: {entry} had no linked form after {name} built it alone")

    # A cache entry with a slow-form marker and no linked form runs the tests of its
    # build in the simulator's slower form.
    entries = os.listdir(cache) if os.path.isdir(cache) else []
    for name in sorted(entries):
        entry = name[:-len(".slow")]
        if name.endswith(".slow") and entry + ".link" not in entries:
            print(f"simulator cache: {entry} has no linked form, so the tests of its build run "
                  "in the slower form")

    for test in scheduler.not_run:
        print(f"{'NOT RUN':14s} {test['name']:40s} stopped at the first failure")
    passed = sum(1 for _, ok in results if ok)
    unexpected = [name for name, ok in results if not ok and name not in known]
    expected_failures = [name for name, ok in results if not ok and name in known]
    for name in expected_failures:
        print(f"known failure: {name}: {known[name]}")
    print(f"{passed} passed, {len(unexpected)} failed")
    print(f"{len(results)} tests on {arguments.jobs} jobs in {elapsed:.0f} s, {totals['wall']:.0f} s "
          f"of summed test time, {totals['cpu']:.0f} CPU seconds")
    if expected_failures:
        print(f"{len(expected_failures)} known failures did not pass "
              "(listed in dv/known_failures.list)")
    sys.exit(1 if unexpected else 0)


if __name__ == "__main__":
    main()
