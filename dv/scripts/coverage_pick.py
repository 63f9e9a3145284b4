#!/usr/bin/env python3
import argparse
import collections
import datetime
import fnmatch
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import coverage  # noqa: E402

ROOT = coverage.ROOT
DEFAULT_LIST = os.path.join(ROOT, "dv", "coverage_tests.list")
VERDICT = re.compile(r"^    (FAIL|TIMEOUT|NO DATA|ERROR|BUILD ERROR)\s+([^\s:]+)")


# RUN DATA
def read_run(build_dir):
    """Tests of a full coverage run that passed and were merged, with their
    CPU seconds, and the CPU seconds of each model's build."""
    report = os.path.join(build_dir, "report.txt")
    if not os.path.exists(report):
        sys.exit(f"{report}: missing, the coverage run did not finish")
    with open(report) as handle:
        text = handle.read()
    failed = {match.group(2) for match in map(VERDICT.match, text.splitlines()) if match}
    counted = re.search(r"^tests passing under Verilator: (\d+) of (\d+)", text, re.M)
    if not counted:
        sys.exit(f"{report}: no count of passing tests")
    passed = {}
    for folder in sorted(os.listdir(os.path.join(build_dir, "runs"))):
        run = os.path.join(build_dir, "runs", folder)
        if folder in failed or not os.path.isdir(run):
            continue
        data = os.path.join(run, "coverage.dat")
        cpu = os.path.join(run, "run.cpu")
        if not os.path.exists(data) or not os.path.exists(cpu):
            sys.exit(f"{run}: no coverage.dat or run.cpu, although the run is not listed as failed")
        passed[folder] = dict(data=data, cpu=coverage.cpu_seconds(cpu))
    builds = {}
    for name in sorted(os.listdir(os.path.join(build_dir, "models"))):
        paths = [os.path.join(build_dir, "models", name, step + ".cpu")
                 for step in ("verilate", "compile")]
        if all(os.path.exists(path) for path in paths):
            builds[name] = sum(coverage.cpu_seconds(path) for path in paths)
    # A run folder left from an earlier run with other tests would add data
    if len(passed) != int(counted.group(1)):
        sys.exit(f"{build_dir}: {len(passed)} passing runs found, the report counts "
                 f"{counted.group(1)}")
    listing = re.search(r"^    the tests of (\S+), \d+ of the (\d+) tests", text, re.M)
    scope = f"the tests of {listing.group(1)}" if listing else "every test"
    return passed, builds, scope


def unit_of(where):
    parts = os.path.normpath(where).split(os.sep)
    return parts[1] if len(parts) > 2 else parts[0]


def hit_points(path, removed):
    """Points of one data file with a count above zero. A line or branch point
    of the design files that the figures count is taken once without its
    instance (a site) and once per instance, as lcov counts branches per
    instance. A cover point is taken by name and file, as the report sums it."""
    points = set()
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition(" ")
            if count == "0":
                continue
            fields = dict(item.split("\x02", 1) for item in key[3:-1].split("\x01")
                          if "\x02" in item)
            kind = fields.get("t", "")
            where = fields.get("f", "")
            if kind in ("user", "covergroup"):
                name = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
                if not name or name == "cover":
                    name = f"{where}:{fields.get('l', '0')}"
                points.add(("cover", name, where))
            elif "rtl/" in where and not any(fnmatch.fnmatch(where, rule) for rule in removed):
                site = (where, fields.get("l", ""), fields.get("n", ""), kind, fields.get("o", ""),
                        fields.get("S", ""))
                points.add(("site",) + site)
                points.add(("instance",) + site + (fields.get("h", ""),))
    return points


# PICK
def pick(tests, points, cpu, model_of, builds, cover_hits):
    """Greedy cover of every point that the full set hits, by new points per CPU
    second, where a test of a model not yet picked also pays for its build.
    Each cover point must be hit by cover_hits picked tests, or by as many as
    hit it in the full set. Tests that later picks made redundant are then
    dropped, dearest first."""
    hitters = collections.Counter(point for name in tests for point in points[name])
    required = {point: min(count, cover_hits if point[0] == "cover" else 1)
                for point, count in hitters.items()}
    left = dict(required)
    picked = []
    models = set()

    def cost(name):
        return cpu[name] + (0.0 if model_of[name] in models else builds[model_of[name]])

    while left:
        wanted = left.keys()
        best = max((name for name in tests if name not in picked),
                   key=lambda name: (len(points[name] & wanted) / max(cost(name), 0.1), name))
        if not points[best] & wanted:
            break
        picked.append(best)
        models.add(model_of[best])
        for point in points[best] & wanted:
            left[point] -= 1
            if not left[point]:
                del left[point]

    held = collections.Counter(point for name in picked for point in points[name])
    for name in sorted(picked, key=lambda name: -cpu[name]):
        if all(held[point] > required[point] for point in points[name]):
            picked.remove(name)
            held.subtract(points[name])
    return picked, set(required), required


# FIGURES
def figures(merged, work, rules):
    """Per-unit lines and branches, cover points and the lcov data of one merged
    file, as make coverage reports them."""
    os.makedirs(work, exist_ok=True)
    design = coverage.design_tracefile(merged, work, rules)
    out = []
    below, missed, absent = coverage.report(design, coverage.read_cover_points(merged), work, out)
    lines = set()
    branches = collections.Counter()  # hit lcov branch entries, one per instance
    where = None
    with open(design) as handle:
        for line in handle:
            if line.startswith("SF:"):
                where = line[3:].strip()
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                if int(count):
                    lines.add((where, int(number)))
            elif line.startswith("BRDA:"):
                number, block, branch, count = line[5:].strip().rsplit(",", 3)
                if count not in ("0", "-"):
                    branches[(where, number, block, branch)] += 1
    covers = {name for (name, _), count in coverage.read_cover_points(merged).items() if count}
    rows = {}
    for row in out:
        match = re.match(r"^(\w+)\s+(\d+/\d+)\s+([\d.]+%)\s+(\d+/\d+)\s+([\d.]+%)", row)
        if match:
            rows[match.group(1)] = match.groups()[1:]
    return dict(rows=rows, below=below, missed=missed, absent=absent, lines=lines, covers=covers,
                branches=branches)


def merge(files, target):
    coverage.command_output(["verilator_coverage", "-write", target] + files)


def git_commit(folder):
    result = subprocess.run(["git", "-C", folder, "rev-parse", "--short", "HEAD"],
                            stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True)
    return result.stdout.strip() if result.returncode == 0 else ""


# MAIN
def main():
    parser = argparse.ArgumentParser(
        description="Picks the tests that make coverage runs from the per-test data of a "
        "full coverage run and writes them to the coverage test list.")
    parser.add_argument("--run", default=os.path.join(ROOT, "build", "coverage_full"),
                        help="build folder of a full run (make coverage-full)")
    parser.add_argument("--source", default="",
                        help="the tree that made the run, for its commit (default: the "
                        "repository that holds the run folder)")
    parser.add_argument("--commit", default="",
                        help="commit that made the run, where the tree has moved on since")
    parser.add_argument("--run-note", default="",
                        help="a sentence on how the run's tree differs from that commit")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "coverage_pick"))
    parser.add_argument("--output", default=DEFAULT_LIST)
    parser.add_argument("--keep", action="append", default=[],
                        help="a test that failed in the run and stays in the list, as the "
                        "only one aimed at its logic; it adds no data to the figures here")
    parser.add_argument("--cover-hits", type=int, default=1,
                        help="picked tests that must hit each cover point, so that a cover "
                        "point that a change of stimulus moves out of one test is still hit")
    arguments = parser.parse_args()
    run_dir = os.path.abspath(arguments.run)
    rules = coverage.read_exclusions()
    removed = ["*" + rule.pattern for rule in rules if not rule.lines]

    passed, builds, scope = read_run(run_dir)
    listed = {test["name"]: test for test in coverage.read_tests([])}
    unknown = sorted(set(passed) - set(listed))
    if unknown:
        sys.exit("tests of the run that no tests.list holds any more: " + ", ".join(unknown))
    tests = sorted(passed)
    kept = sorted(set(arguments.keep) - set(tests))
    if set(kept) - set(listed):
        sys.exit("--keep names a test that no tests.list holds: "
                 + ", ".join(sorted(set(kept) - set(listed))))
    model_of = {name: coverage.build_name(coverage.build_key(listed[name])) for name in tests}
    missing_builds = sorted({model_of[name] for name in tests} - set(builds))
    if missing_builds:
        sys.exit("no build figures for " + ", ".join(missing_builds))

    # Pick on the points of the design, then again with every instance's points
    # in each unit that the pick took under the floor, until none is.
    os.makedirs(arguments.work, exist_ok=True)
    full_merged = os.path.join(arguments.work, "full.dat")
    pick_merged = os.path.join(arguments.work, "picked.dat")
    merge([passed[name]["data"] for name in tests], full_merged)
    full = figures(full_merged, os.path.join(arguments.work, "full"), rules)
    cpu = {name: passed[name]["cpu"] for name in tests}
    print(f"reading the data of {len(tests)} passing tests", flush=True)
    every = {name: hit_points(passed[name]["data"], removed) for name in tests}
    whole_units = set()
    while True:
        points = {name: {point for point in every[name]
                         if point[0] != "instance" or unit_of(point[1]) in whole_units}
                  for name in tests}
        picked, goal, required = pick(tests, points, cpu, model_of, builds,
                                      arguments.cover_hits)
        print(f"picked {len(picked)} of {len(tests)} tests, merging their data", flush=True)
        merge([passed[name]["data"] for name in picked], pick_merged)
        subset = figures(pick_merged, os.path.join(arguments.work, "picked"), rules)
        low = set(subset["below"]) - set(full["below"]) - {"block"}
        if "block" in subset["below"] and "block" not in full["below"]:
            low |= set(full["rows"]) - {"block"}
        if not low - whole_units:
            break
        print("under the floor with the picked tests: " + ", ".join(sorted(low)), flush=True)
        whole_units |= low
    lost = goal - set().union(*(points[name] for name in picked))
    held = collections.Counter(point for name in picked for point in points[name])
    single = sorted(point[1] for point in goal if point[0] == "cover" and held[point] == 1)
    single_full = sum(1 for point in goal if point[0] == "cover" and required[point] == 1
                      and sum(1 for name in tests if point in points[name]) == 1)
    built_tops = {listed[name]["top"] for name in picked}
    instances_lost = (set().union(*(every[name] for name in tests))
                      - set().union(*(every[name] for name in picked)))
    instances_lost = [point for point in instances_lost if point[0] == "instance"]
    unbuilt = sum(1 for point in instances_lost if point[-1].split(".")[0] not in built_tops)
    lost_lines = sorted(full["lines"] - subset["lines"])
    lost_covers = sorted(full["covers"] - subset["covers"])
    lost_sites = sorted(point for point in lost if point[0] == "site")
    lost_entries = sum((full["branches"] - subset["branches"]).values())

    models_all = sorted({model_of[name] for name in tests})
    models_picked = sorted({model_of[name] for name in picked})
    run_cpu = sum(cpu.values())
    pick_cpu = sum(cpu[name] for name in picked)
    build_cpu = sum(builds[name] for name in models_all)
    pick_build_cpu = sum(builds[name] for name in models_picked)
    commit = arguments.commit or git_commit(arguments.source or os.path.dirname(run_dir))
    when = datetime.datetime.fromtimestamp(os.path.getmtime(os.path.join(run_dir, "report.txt")),
                                           datetime.timezone.utc).strftime("%Y-%m-%d %H:%M UTC")

    header = [
        "Generated by dv/scripts/coverage_pick.py (make coverage-pick after make "
        "coverage-full), do not edit.",
        (f"From the full make coverage run of commit {commit or 'unknown'}, finished {when}: "
         if scope == "every test" else
         f"From the make coverage run of {scope} (not every test) at commit "
         f"{commit or 'unknown'}, finished {when}: ")
        + f"{len(tests)} passing tests on {len(models_all)} models.",
    ] + ([arguments.run_note] if arguments.run_note else []) + [
        f"Picked {len(picked)} tests on {len(models_picked)} models. CPU seconds of the runs "
        f"{pick_cpu:.0f} of {run_cpu:.0f}, of the model builds {pick_build_cpu:.0f} of "
        f"{build_cpu:.0f} (as measured in that run). Each cover point is hit by "
        f"{arguments.cover_hits} of them where the full set allows (--cover-hits).",
        f"Lost against the tests of that run: {len(lost_lines)} lines, {len(lost_sites)} line and "
        f"branch points of the design, {len(lost_covers)} cover points.",
        f"lcov counts a branch once per instance, and {lost_entries} of the branch entries that "
        f"the full set hits are not hit. They come from {len(instances_lost)} points of single "
        f"instances, {unbuilt} of them in testbenches that are not built.",
        f"Cover points hit by one picked test only: {len(single)} ({single_full} of them hit "
        f"by one test of the full set). A change that moves the stimulus of such a test can "
        "leave its cover point missed, and make coverage then fails.",
        "Units whose every instance keeps its hits, to stay above the floor: "
        + (", ".join(sorted(whole_units)) or "none") + ".",
        "Kept although they failed in that run, so their coverage is not in the figures: "
        + (", ".join(kept) or "none") + ".",
        "Models not built: " + (", ".join(sorted(set(models_all) - set(models_picked)))
                                or "none") + ".",
        "Lines and branches per unit as make coverage counts them, full set and picked tests:",
    ]
    units = sorted(set(full["rows"]) | set(subset["rows"]), key=lambda unit: (unit == "block", unit))
    for unit in units:
        before = full["rows"].get(unit, ("-",) * 4)
        after = subset["rows"].get(unit, ("-",) * 4)
        header.append(f"  {unit:8s} lines {before[0]:>11s} {before[1]:>6s} -> {after[0]:>11s} "
                      f"{after[1]:>6s}   branches {before[2]:>11s} {before[3]:>6s} -> "
                      f"{after[2]:>11s} {after[3]:>6s}")
    for where, number in lost_lines:
        header.append(f"lost line: {where}:{number}")
    for point in lost_sites:
        header.append(f"lost point: {point[1]}:{point[2]} {point[4]} {point[5]}")
    for name in lost_covers:
        header.append(f"lost cover point: {name}")
    if subset["below"] or subset["missed"] or subset["absent"]:
        header.append("The picked tests do NOT meet the coverage checks: below the floor "
                      f"{subset['below']}, missed {len(subset['missed'])}, absent "
                      f"{subset['absent']}.")

    with open(arguments.output, "w") as handle:
        for line in header:
            handle.write("# " + line + "\n")
        for name in sorted(picked + kept):
            handle.write(f"{name}  # {cpu[name]:.0f} CPU s\n" if name in cpu
                         else f"{name}  # failed in that run\n")
    print("\n".join(header))
    print(f"wrote {os.path.relpath(arguments.output, ROOT)}")
    sys.exit(1 if lost or lost_lines or lost_covers or subset["below"] or subset["missed"]
             or subset["absent"] else 0)


if __name__ == "__main__":
    main()
