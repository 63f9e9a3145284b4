#!/usr/bin/env python3
"""Run every line of dv/*/tests.list (or tests_long.list) on the simulator and summarize."""
import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_MARK = "BNL_TEST_PASS"
TOP_LEVEL_PREFIX = ["-f", "rtl/build/default.f", "-f", "rtl/bnl_checkers.f"]


def read_tests(selection, units, list_name):
    tests = []
    for listing in sorted(glob.glob(os.path.join(ROOT, "dv", "*", list_name))):
        unit = os.path.basename(os.path.dirname(listing))
        if units and unit not in units:
            continue
        with open(listing) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = line.split()
                if len(fields) < 4:
                    sys.exit(f"{listing}:{number}: expected name, file list, top and seed")
                name, file_list, top, seed = fields[:4]
                if selection and name not in selection:
                    continue
                tests.append(dict(unit=unit, name=name, file_list=file_list, top=top,
                                  seed=seed, plusargs=fields[4:]))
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


def run_one(test, build_dir, timeout, elab_first):
    log_path = os.path.join(build_dir, test["name"] + ".log")
    sources = TOP_LEVEL_PREFIX if test["unit"] == "top" else []
    sources = sources + ["-f", test["file_list"], "--top", test["top"]]
    started = time.time()
    if elab_first:
        elab = subprocess.run(["poppy", "elab"] + sources, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, errors="replace")
        if elab.returncode != 0:
            with open(log_path, "w") as handle:
                handle.write(elab.stdout)
            return test["name"], "BUILD ERROR", time.time() - started, log_path, []
    command = ["poppy", "sim"] + sources + ["--seed", test["seed"]]
    command += ["+bnl_out_dir=" + build_dir] + test["plusargs"]
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout, text=True,
                                errors="replace")
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or "") if isinstance(expired.stdout, str) else ""
        output += f"\nwall-clock limit of {timeout} s reached\n"
        with open(log_path, "w") as handle:
            handle.write(" ".join(command) + "\n" + output)
        return test["name"], "TIMEOUT", time.time() - started, log_path, []
    with open(log_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    passed = code == 0 and any(line.strip() == PASS_MARK for line in output.splitlines())
    measures = [line.strip() for line in output.splitlines() if line.startswith("BNL_MEASURE")]
    return test["name"], "PASS" if passed else "FAIL", time.time() - started, log_path, measures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--list", default="", help="comma-separated dv folders to run")
    parser.add_argument("--long", action="store_true",
                        help="run the lines of dv/*/tests_long.list instead of tests.list")
    parser.add_argument("--elab-first", action="store_true",
                        help="elaborate before simulating and report build errors apart")
    parser.add_argument("select", nargs="*")
    arguments = parser.parse_args()

    os.makedirs(arguments.build, exist_ok=True)
    units = [unit for unit in arguments.list.split(",") if unit]
    list_name = "tests_long.list" if arguments.long else "tests.list"
    tests = read_tests(arguments.select, units, list_name)
    known = read_known_failures()
    if not tests:
        sys.exit("no tests selected")

    results = []
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = [pool.submit(run_one, test, arguments.build, arguments.timeout,
                               arguments.elab_first) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds, log_path, measures = future.result()
            passed = verdict == "PASS"
            if passed:
                state = "PASS" if name not in known else "PASS (listed as known failure)"
            elif name in known:
                state = "KNOWN FAILURE"
            else:
                state = verdict
            print(f"{state:14s} {name:40s} {seconds:7.1f} s  {os.path.relpath(log_path, ROOT)}",
                  flush=True)
            for measure in measures:
                print(f"    {measure}", flush=True)
            results.append((name, passed))

    passed = sum(1 for _, ok in results if ok)
    unexpected = [name for name, ok in results if not ok and name not in known]
    expected = [name for name, ok in results if not ok and name in known]
    for name in expected:
        print(f"known failure: {name}: {known[name]}")
    print(f"{passed} passed, {len(unexpected)} failed")
    if expected:
        print(f"{len(expected)} known failures did not pass (listed in dv/known_failures.list)")
    sys.exit(1 if unexpected else 0)


if __name__ == "__main__":
    main()
