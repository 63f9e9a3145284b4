#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the repository and run its tests.

A mutant is killed when a test that passes on the design fails on the copy, and its
run stops at that first failing test. Each simulation ends at its first error, which
already decides the kill. A copy that does not build, or a run stopped by
the wall-clock limit, is reported as such and never counted as a kill.
"""
import argparse
import concurrent.futures
import os
import re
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


def drawing_commit(row):
    """The commit that added the row to the table, where its line was drawn."""
    log = subprocess.run(["git", "log", "--reverse", "--format=%H", "-S", row["id"] + "\t",
                          "--", "dv/mutants/mutants.tsv"], cwd=ROOT, capture_output=True,
                         text=True)
    commits = log.stdout.split()
    return commits[0] if log.returncode == 0 and commits else None


def locate(row, lines):
    """Index of the row's line, which must hold the old text exactly."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    return None


def follow(row):
    """Line number that the row's line has now, mapped through git's diff from the
    drawing commit to the working tree; None when the line was changed or removed, or
    when the drawing commit's file did not hold the text at the drawn line."""
    commit = drawing_commit(row)
    if commit is None:
        return None
    show = subprocess.run(["git", "show", f"{commit}:dv/mutants/mutants.tsv"], cwd=ROOT,
                          capture_output=True, text=True)
    drawn = [text.split("\t") for text in show.stdout.splitlines()]
    drawn = [fields for fields in drawn if fields[0] == row["id"]]
    if not drawn or drawn[0][3] != row["file"] or drawn[0][5] != row["old"]:
        return None
    number = int(drawn[0][4])
    before = subprocess.run(["git", "show", f"{commit}:{row['file']}"], cwd=ROOT,
                            capture_output=True, text=True).stdout.splitlines()
    if number > len(before) or before[number - 1].strip() != row["old"]:
        return None
    diff = subprocess.run(["git", "diff", "--histogram", "-U0", commit, "--", row["file"]],
                          cwd=ROOT, capture_output=True, text=True)
    if diff.returncode != 0:
        return None
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff.stdout,
                            re.MULTILINE):
        old_start, old_count, new_start, new_count = hunk.groups()
        old_count = 1 if old_count is None else int(old_count)
        new_count = 1 if new_count is None else int(new_count)
        old_first = int(old_start) if old_count else int(old_start) + 1
        if number < old_first:
            break
        if number < old_first + old_count:
            return None
        shift = int(new_start) + new_count - (old_first + old_count) + (0 if new_count else 1)
    return number + shift


def check_lines(rows, renumber):
    """Report every row whose old text is not at its line. With renumber, rows whose
    unchanged line only moved get the new line number and nothing else. A text that
    now stands once in its file is taken there; a text that stands several times is
    taken where git's diff maps the drawn line."""
    moved = {}
    missing = []
    for row in rows:
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.readlines()
        if locate(row, lines) is not None:
            continue
        places = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        place = places[0] if len(places) == 1 else follow(row)
        if place not in places:
            missing.append(row["id"])
            print(f"{row['id']}  {row['file']}:{row['line']}  line gone")
        else:
            moved[row["id"]] = place
            print(f"{row['id']}  {row['file']}:{row['line']}  moved to line {place}")
    if renumber and moved:
        with open(TABLE) as handle:
            table = handle.read().splitlines(keepends=True)
        for index, text in enumerate(table[1:], 1):
            fields = text.split("\t")
            if fields[0] in moved:
                fields[4] = str(moved[fields[0]])
                table[index] = "\t".join(fields)
        with open(TABLE, "w") as handle:
            handle.writelines(table)
        print(f"{len(moved)} rows renumbered")
        moved = {}
    print(f"{len(rows) - len(moved) - len(missing)} of {len(rows)} rows at their line")
    return 1 if moved or missing else 0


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
        return row["id"], "OLD TEXT NOT AT ITS LINE", ""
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
    parser.add_argument("--check", action="store_true",
                        help="only report rows whose old text is not at their line")
    parser.add_argument("--renumber", action="store_true",
                        help="give rows whose line only moved their new line number")
    arguments = parser.parse_args()

    arguments.build = os.path.abspath(arguments.build)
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
    if arguments.check or arguments.renumber:
        sys.exit(check_lines(rows, arguments.renumber))
    waived = read_waivers()
    failing = known_failures()
    for row in rows:
        listed = failing.intersection(test_names(row["tests"]))
        if listed:
            sys.exit(f"{row['id']} runs known failures {', '.join(sorted(listed))}, "
                     "which would count as kills")

    # A row with a miter job is expected to survive every test of its column and
    # then its proof, so it starts first and the short rows fill the other jobs.
    rows.sort(key=lambda row: not os.path.exists(
        os.path.join(ROOT, "dv", "mutants", "equiv", row["id"] + ".sby")))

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
