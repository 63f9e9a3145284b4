#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the repository and run its tests.

A mutant is killed when a test that passes on the design fails on the copy, and its
run stops at that first failing test. Each simulation ends at its first error, which
already decides the kill. A copy that does not build, or a run stopped by
the wall-clock limit, is reported as such and never counted as a kill.
"""
import argparse
import concurrent.futures
import difflib
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
COPY_ITEMS = ["rtl", "dv", "tools", "Makefile"]


def read_rows():
    with open(TABLE) as handle:
        lines = handle.read().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle.read().splitlines()[1:]:
                if line.strip():
                    mutant, reason = line.split("\t", 1)
                    waived[mutant] = reason
    return waived


def known_failures():
    """Tests that fail on the design, which would kill every mutant they run against."""
    names = set()
    path = os.path.join(ROOT, "dv", "known_failures.list")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if fields:
                    names.add(fields[0])
    return names


def test_names(column):
    """The tests column names single tests and units (their whole tests.list,
    less its known failures, which cannot kill), in the order they run. The
    cheapest test that kills the row comes first."""
    names = []
    failing = known_failures()
    for item in column.split(","):
        listing = os.path.join(ROOT, "dv", item, "tests.list")
        if os.path.exists(listing):
            with open(listing) as handle:
                for line in handle:
                    fields = line.split("#", 1)[0].split()
                    if fields and fields[0] not in failing and fields[0] not in names:
                        names.append(fields[0])
        elif item not in names:
            names.append(item)
    return names


def drawn_lines(row):
    """The row's file as it stood in the commit that added the row, if any."""
    log = subprocess.run(["git", "log", "--reverse", "--format=%H", "-S", row["id"] + "\t",
                          "--", "dv/mutants/mutants.tsv"], cwd=ROOT, capture_output=True,
                         text=True)
    commits = log.stdout.split()
    if log.returncode != 0 or not commits:
        return None
    show = subprocess.run(["git", "show", f"{commits[0]}:{row['file']}"], cwd=ROOT,
                          capture_output=True, text=True)
    return show.stdout.splitlines(keepends=True) if show.returncode == 0 else None


def locate(row, lines):
    """Index of the row's line in the current file, following it through edits."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number

    # Map the line through the diff from the file as drawn to the file now.
    before = drawn_lines(row)
    if before and number < len(before) and before[number].strip() == row["old"]:
        matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
        for tag, i1, i2, j1, _ in matcher.get_opcodes():
            if tag == "equal" and i1 <= number < i2:
                return j1 + number - i1
        return None

    # Lines drawn before they were committed: take the nearest copy of the text.
    places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    nearest = min(places, key=lambda i: abs(i - number), default=None)
    if nearest is None or abs(nearest - number) > 20:
        return None
    return nearest


def timed_run(command, folder):
    """Output, exit status, wall seconds and CPU seconds of a command, the CPU time
    including every process it waited for."""
    started = time.time()
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace")
    output = process.stdout.read()
    process.stdout.close()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return (output, process.returncode, time.time() - started,
            usage.ru_utime + usage.ru_stime)


def run_mutant(row, build_root, timeout, times):
    copy = os.path.join(build_root, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPY_ITEMS:
        source = os.path.join(ROOT, item)
        target = os.path.join(copy, item)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)

    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = locate(row, lines)
    if number is None:
        return row["id"], "LINE GONE", ""
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)

    command = [sys.executable, "tools/run_tests.py", "--jobs", "1", "--timeout", str(timeout),
               "--build", os.path.join(copy, "build", "test"), "--elab-first",
               "--stop-on-fail", "--stop-at-error"]
    command += test_names(row["tests"])
    output, status, seconds, cpu = timed_run(command, copy)
    times[row["id"]] = (seconds, cpu)
    summary = [line for line in output.splitlines() if line.endswith(" failed")]
    if status not in (0, 1) or not summary:
        return row["id"], "RUNNER ERROR", output
    if "BUILD ERROR" in output:
        return row["id"], "BUILD ERROR", output
    if "TIMEOUT " in output and "FAIL " not in output:
        return row["id"], "WALL-CLOCK LIMIT", output
    killed = [line.split()[1] for line in output.splitlines() if line.startswith("FAIL ")]
    if killed:
        return row["id"], "KILLED by " + ",".join(killed), output

    # A survivor with a miter job in equiv/ is proved equivalent or stays a survivor.
    if os.path.exists(os.path.join(ROOT, "dv", "mutants", "equiv", row["id"] + ".sby")):
        proof_command = [sys.executable, os.path.join(ROOT, "dv", "mutants", "prove.py"),
                         row["id"]]
        proof_output, proof_status, proof_seconds, proof_cpu = timed_run(proof_command, ROOT)
        output += proof_output
        times[row["id"]] = (seconds + proof_seconds, cpu + proof_cpu)
        if proof_status == 0:
            return row["id"], "PROVED EQUIVALENT", output
        return row["id"], "SURVIVED, equivalence not proved", output
    return row["id"], "SURVIVED", output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--units", default="", help="comma-separated units to run, default all")
    parser.add_argument("--rows", default="", help="comma-separated rows to run, default all")
    parser.add_argument("--exclude", default="", help="comma-separated rows left out")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    arguments = parser.parse_args()

    rows = read_rows()
    if arguments.units:
        selected = arguments.units.split(",")
        rows = [row for row in rows if row["unit"] in selected]
    if arguments.rows:
        rows = [row for row in rows if row["id"] in arguments.rows.split(",")]
    if arguments.exclude:
        left_out = arguments.exclude.split(",")
        rows = [row for row in rows if row["id"] not in left_out]
        print(f"rows left out: {', '.join(left_out)}")
    if not rows:
        sys.exit("no mutants selected")
    waived = read_waivers()
    failing = known_failures()
    for row in rows:
        listed = failing.intersection(test_names(row["tests"]))
        if listed:
            sys.exit(f"{row['id']} runs known failures {', '.join(sorted(listed))}, "
                     "which would count as kills")

    outcomes = {}
    times = {}
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = [pool.submit(run_mutant, row, arguments.build, arguments.timeout, times)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            mutant, state, output = future.result()
            outcomes[mutant] = state
            seconds, cpu = times.get(mutant, (0.0, 0.0))
            print(f"{mutant}  {seconds:6.0f} s  {cpu:6.0f} CPU s  {state}", flush=True)
            with open(os.path.join(arguments.build, mutant + ".log"), "w") as handle:
                handle.write(output)

    killed = sum(1 for state in outcomes.values() if state.startswith("KILLED"))
    proved = sum(1 for state in outcomes.values() if state == "PROVED EQUIVALENT")
    survivors = [m for m, s in outcomes.items() if s.startswith("SURVIVED") and m not in waived]
    broken = [m for m, s in outcomes.items()
              if not s.startswith("KILLED") and not s.startswith("SURVIVED")
              and s != "PROVED EQUIVALENT"]
    for mutant in sorted(outcomes):
        if mutant in waived and outcomes[mutant] == "SURVIVED":
            print(f"{mutant} survived, waived: {waived[mutant]}")
    print(f"{killed} killed, {proved} proved equivalent, {len(survivors)} survived, "
          f"{len(broken)} not run to a verdict")
    print(f"{time.time() - started:.0f} s of wall time with {arguments.jobs} jobs, "
          f"{sum(cpu for _, cpu in times.values()):.0f} CPU s in the rows")
    sys.exit(1 if survivors or broken else 0)


if __name__ == "__main__":
    main()
