#!/usr/bin/env python3
"""Merge the coverage data of every Verilator test and check the sign-off figures per build."""

import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TESTS_LIST = Path(os.environ.get("TESTS_LIST", "dv/tests.list"))
KNOWN_ISSUES = Path(os.environ.get("KNOWN_ISSUES", "dv/known_issues.list"))
EXCLUSIONS = Path("dv/coverage_exclusions.list")
OUT = Path("build/coverage")
RUN = OUT / "run"
TEST_RUN = Path(os.environ.get("TEST_ROOT", "build/test"))
BUILDS = {"large": "rtl/fm_large.f", "small": "rtl/fm_small.f"}
TARGET = 90.0
KINDS = ("verilator", "icarus", "pytest")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_tests():
    tests = []
    for text in TESTS_LIST.read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 4 or fields[1] not in KINDS:
            fail(f"{TESTS_LIST}: cannot parse the line for '{fields[0]}'")
        plusargs = [arg for arg in fields[4:] if arg != "-"]
        tests.append((fields[0], fields[1], fields[2], fields[3], plusargs))
    if not tests:
        fail(f"{TESTS_LIST}: no tests")
    return tests


def read_known():
    known = {}
    for text in KNOWN_ISSUES.read_text().splitlines():
        fields = text.split(None, 1)
        if fields and not fields[0].startswith("#"):
            known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


def builds_of(sources):
    """Builds whose file list a test compiles. A test of neither (the RAM tiling test) counts for both."""
    items = sources.split(",")
    found = [build for build, filelist in BUILDS.items() if filelist in items]
    return found or list(BUILDS)


def run_tests(tests):
    # The first test of each build starts first, the most shared builds ahead
    users = defaultdict(int)
    for test in tests:
        users[(test[2], test[3])] += 1
    seen = set()
    leaders, followers = [], []
    for test in tests:
        build = (test[2], test[3])
        (followers if build in seen else leaders).append(test)
        seen.add(build)
    leaders.sort(key=lambda test: -users[(test[2], test[3])])

    env = dict(os.environ, VL_COVERAGE="1", TEST_ROOT=str(RUN))
    jobs = int(os.environ.get("JOBS", os.cpu_count()))

    def run(test):
        name, kind, top, sources, plusargs = test
        subprocess.run(["scripts/run_test.sh", name, kind, top, sources, *plusargs], env=env)

    with ThreadPoolExecutor(jobs) as pool:
        list(pool.map(run, leaders + followers))


def parse_point(text):
    key, count = text[2:].rsplit(" ", 1)
    fields = {}
    for item in key.strip("'").split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields, int(count)


def read_exclusions():
    rules = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split(" | ", 2)]
        if len(fields) != 3 or not all(fields):
            fail(f"{EXCLUSIONS}:{number}: expected 'files | match | reason'")
        files, match, reason = fields
        if match != "checks" and not match.startswith("text "):
            fail(f"{EXCLUSIONS}:{number}: unknown match '{match}'")
        rules.append({"line": number, "files": files, "match": match, "reason": reason})
    return rules


def checker_lines(lines):
    # Lines of `ifndef SYNTHESIS regions that have no `else, which hold only checks
    excluded = set()
    stack = []
    for number, text in enumerate(lines, 1):
        word = text.strip().split(" ")[0]
        if word in ("`ifdef", "`ifndef"):
            stack.append([number, text.strip() == "`ifndef SYNTHESIS", False])
        elif word in ("`else", "`elsif") and stack:
            stack[-1][2] = True
        elif word == "`endif" and stack:
            start, synthesis, has_else = stack.pop()
            if synthesis and not has_else:
                excluded.update(range(start, number + 1))
    return excluded


def excluded_by(rule, point, sources):
    path, line = point[0], point[1]
    if not fnmatch.fnmatch(path, rule["files"]):
        return False
    if rule["match"] == "checks":
        return line in sources[path]["checks"]
    pattern = rule["match"][len("text "):]
    return re.search(pattern, sources[path]["lines"][line - 1]) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_points(merged):
    points = defaultdict(int)
    covers = defaultdict(int)
    for text in merged.read_text().splitlines():
        if not text.startswith("C "):
            continue
        fields, count = parse_point(text)
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if os.path.isabs(path):
            path = os.path.relpath(path)
        if kind in ("line", "branch"):
            if path.startswith("rtl/"):
                key = (path, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
                points[key] += count
        elif kind == "toggle":
            continue
        else:
            name = fields.get("o", "") or f"{path}:{fields.get('l')}"
            covers[(fields.get("h", ""), name, path, fields.get("l"))] += count
    if not points:
        fail(f"no line or branch points of rtl/ in {merged}")
    return points, covers


def exclusions(points, rules, used):
    """Points dropped by the rules, the first matching rule counted in used."""
    sources = {}
    for path in {point[0] for point in points}:
        lines = Path(path).read_text().splitlines()
        sources[path] = {"lines": lines, "checks": checker_lines(lines)}
    dropped = set()
    counts = defaultdict(int)
    for point in points:
        for rule in rules:
            if excluded_by(rule, point, sources):
                dropped.add(point)
                counts[rule["line"]] += 1
                used[rule["line"]] += 1
                break
    return dropped, counts, sources


def build_report(build, points, rules, used):
    dropped, counts, sources = exclusions(points, rules, used)
    print(f"\n{build} build: exclusions")
    for rule in rules:
        print(f"  {counts[rule['line']]:5d} points  {rule['files']} | {rule['match']}")

    # Per-file figures
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    uncovered = []
    for point, count in sorted(points.items()):
        if point in dropped:
            continue
        figures = table[point[0]][point[3]]
        figures[1] += 1
        if count:
            figures[0] += 1
        else:
            uncovered.append(point)

    print(f"\n{build} build: RTL coverage, Verilator line points (statement blocks) and branch points"
          " (if, else, ?: arms)")
    print(f"  {'file':28s} {'line':>16s} {'branch':>16s}")
    below = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(table):
        row = []
        low = False
        for kind in ("line", "branch"):
            hit, total = table[path][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            row.append(f"{hit:5d}/{total:<5d}{percent(hit, total):5.1f}%")
            low |= percent(hit, total) < TARGET
        print(f"  {path:28s} {row[0]:>16s} {row[1]:>16s}{'  below 90%' if low else ''}")
        if low:
            below.append(path)
    row = [f"{h:5d}/{t:<5d}{percent(h, t):5.1f}%" for h, t in totals.values()]
    print(f"  {'total':28s} {row[0]:>16s} {row[1]:>16s}")

    with open(OUT / f"uncovered_{build}.txt", "w") as listing:
        for path, line, column, kind, comment in uncovered:
            text = sources[path]["lines"][line - 1].strip()
            listing.write(f"{path}:{line}:{column} {kind} {comment}  {text}\n")

    passed = True
    for kind, (hit, total) in totals.items():
        if percent(hit, total) < TARGET:
            print(f"FAIL   {build} build: {kind} coverage {percent(hit, total):.1f}% is below {TARGET:.0f}%")
            passed = False
        else:
            print(f"PASS   {build} build: {kind} coverage {percent(hit, total):.1f}%")
    if below:
        print(f"{build} build, files below 90%: " + " ".join(below))
    return passed, set(table)


def cover_report(covers, known):
    """Every cover point must be hit. A point listed as cover:<label> in the known issues is
    reported as known instead of failing."""
    print("\nCover points, hits summed over the passing tests")
    unhit, listed = [], []
    for (scope, name, path, line), count in sorted(covers.items()):
        label = scope if scope.endswith(name) else f"{scope}.{name}"
        reason = known.get(f"cover:{label}")
        note = ""
        if count == 0 and reason is not None:
            listed.append(label)
            note = f"  KNOWN, listed: {reason}"
        elif count == 0:
            unhit.append(label)
        elif reason is not None:
            note = "  (listed as a known issue, take it off the list)"
        print(f"  {count:10d}  {label}{note}")
    if not covers:
        fail("no cover points in the merged data")
    stale = [name for name in known if name.startswith("cover:") and
             name[len("cover:"):] not in {scope if scope.endswith(n) else f"{scope}.{n}"
                                           for scope, n, _, _ in covers}]
    for name in stale:
        print(f"FAIL   {name} is listed as a known issue but is no cover point of the data")
    if listed:
        print(f"KNOWN  {len(listed)} cover points never hit, listed: " + " ".join(listed))
    if unhit:
        print(f"FAIL   {len(unhit)} cover points never hit: " + " ".join(unhit))
    return not unhit and not stale


def report(merged, known, notes):
    """merged maps each build to its merged data file, and "all" to the union."""
    rules = read_exclusions()
    used = defaultdict(int)
    passed = True
    compiled = set()
    for build in BUILDS:
        points, _ = read_points(merged[build])
        build_passed, files = build_report(build, points, rules, used)
        passed &= build_passed
        compiled |= files
    for path in sorted(str(p) for p in Path("rtl").glob("*.sv")):
        if path not in compiled:
            print(f"  {path}: no line or branch points in either build")
    for rule in rules:
        if used[rule["line"]] == 0:
            print(f"FAIL   {EXCLUSIONS}:{rule['line']}: matches no coverage point, remove it")
            passed = False

    _, covers = read_points(merged["all"])
    passed &= cover_report(covers, known)

    print(f"\nAnnotated sources in {OUT}/annotate, uncovered points in {OUT}/uncovered_<build>.txt")
    for note in notes:
        print(note)
    print("coverage: " + ("pass" if passed else "FAIL"))
    return passed


def merge(name, data):
    merged = OUT / f"merged_{name}.dat"
    if not data:
        fail(f"no coverage data for the {name} build")
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True)
    return merged


def main():
    merged = {name: OUT / f"merged_{name}.dat" for name in (*BUILDS, "all")}

    # Report only, from the data of the last run, after an edit of the exclusions
    if sys.argv[1:] == ["--report"]:
        for path in merged.values():
            if not path.exists():
                fail(f"no {path}, run make coverage first")
        sys.exit(0 if report(merged, read_known(), []) else 1)

    for tool in ("verilator", "verilator_coverage"):
        if subprocess.run(["which", tool], capture_output=True).returncode:
            fail(f"{tool} is not on PATH")
    tests = read_tests()
    known = read_known()
    read_exclusions()
    simulated = [test for test in tests if test[1] == "verilator"]
    for test in tests:
        if test[1] != "verilator":
            print(f"SKIP   {test[0]}: {test[1]} test, no RTL coverage (run by make test)")

    # The data of the last make test when it ran with VL_COVERAGE=1 on this very tree, or a run
    # of our own
    subprocess.run(["rm", "-rf", str(OUT)], check=True)
    OUT.mkdir(parents=True)
    stamp = TEST_RUN / "coverage.stamp"
    digest = subprocess.run(["scripts/tree_digest.sh", str(TESTS_LIST)], capture_output=True,
                            text=True, check=True).stdout.strip()
    if stamp.exists() and stamp.read_text().strip() == digest:
        results = TEST_RUN
        print(f"merging the data of the last make test in {TEST_RUN}, built with VL_COVERAGE=1")
    else:
        results = RUN
        RUN.mkdir(parents=True)
        print("no make test data with VL_COVERAGE=1 for this tree, running every Verilator test")
        run_tests(simulated)

    # Verdicts. A passing test without data fails the target, because its points would be lost.
    data = {name: [] for name in merged}
    failed, notes = 0, []
    for name, _, _, sources, _ in simulated:
        result_file = results / name / "result"
        result = result_file.read_text().strip() if result_file.exists() else "fail (no result)"
        if result == "pass":
            dat = results / name / "coverage.dat"
            if not dat.exists():
                print(f"FAIL   {name}: passed but wrote no coverage.dat")
                failed += 1
                continue
            for build in builds_of(sources):
                data[build].append(str(dat))
            data["all"].append(str(dat))
            print(f"PASS   {name}" + (" (listed as a known issue, take it off the list)" if name in known else ""))
        elif name in known:
            print(f"KNOWN  {name}: {result}. Listed: {known[name]}")
            notes.append(f"note: {name} is a listed known issue and failed, so its data is not merged")
        else:
            print(f"FAIL   {name}: {result}")
            failed += 1
    if failed:
        fail(f"{failed} tests failed or left no data, no coverage figures")

    # Merge per build and over both
    for name in merged:
        merge(name, data[name])
    subprocess.run(["verilator_coverage", "--write-info", str(OUT / "coverage.info"), str(merged["all"])],
                   check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotate"), str(merged["all"])],
                   check=True, stdout=subprocess.DEVNULL)

    sys.exit(0 if report(merged, known, notes) else 1)


if __name__ == "__main__":
    main()
