#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run each against its catching test."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
TEST_MAP = ROOT / "dv" / "mutant_tests.map"
TESTS_LIST = ROOT / "dv" / "tests.list"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]
MAX_WAIVED = 2

HEADER = """\
# Mutant table. Every row is a deliberate bug planted in a copy of the RTL under build/mutants/,
# never in the product, to show that its test catches it.
# Rows are added only by scripts/mutants.py draw. A row leaves only when it does not build or its
# line is gone. A line is found by its old text, with runs of whitespace compared as one space.
# The status column is empty, "removed: <why>", "equivalent: <proof>" or
# "waived: <reason>". At most two rows are waived.
"""

# Lines that carry no logic to mutate
SKIP = re.compile(
    r"^\s*(`|(end|begin|else|endcase|endmodule|endfunction|endgenerate|endpackage|default)\b\s*"
    r"(:\s*\w+)?\s*;?\s*$|(module|package|import|parameter|localparam|typedef|input|output|inout|"
    r"logic|wire|reg|bit|int|integer|genvar|function|task|return\s*;|always_ff|always_comb|"
    r"always_latch|initial|generate|assert|assume|cover|property|a_\w+\s*:)\b|\)\s*;?\s*$|\$|\.|"
    r"\w+\s*[:=][^=;]*,?\s*$)")
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|state|valid|ready|count|enable|_en\b|_en_",
                     re.IGNORECASE)


def paren_end(text, start):
    depth = 0
    for pos in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[pos], 0)
        if depth == 0:
            return pos
    return -1


def invert_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_pos = match.end() - 1
    close_pos = paren_end(code, open_pos)
    if close_pos < 0:
        return None
    return code[:open_pos + 1] + "!(" + code[open_pos + 1:close_pos] + ")" + code[close_pos:]


def plus_one(code):
    match = re.search(r"(\d+)'([dh])([0-9a-fA-F]+)\b|(?<![\w'.])(\d+)(?![\w'.])", code)
    if not match:
        return None
    if match.group(1):
        base = 10 if match.group(2) == "d" else 16
        value = int(match.group(3), base) + 1
        text = f"{match.group(1)}'{match.group(2)}{value if base == 10 else format(value, 'x')}"
    else:
        text = str(int(match.group(4)) + 1)
    return code[:match.start()] + text + code[match.end():]


def swap(pattern, new):
    regex = re.compile(pattern)

    def apply(code):
        match = regex.search(code)
        return None if not match else code[:match.start()] + new + code[match.end():]

    return apply


# Fixed operator list, tried in this order from a seeded offset
OPERATORS = [
    ("eq-ne", swap(r"==", "!=")),
    ("ne-eq", swap(r"!=", "==")),
    ("lt-le", swap(r"(?<![<])<(?![<=])", "<=")),
    ("gt-ge", swap(r"(?<![>\-])>(?![>=])", ">=")),
    ("and-or", swap(r"&&", "||")),
    ("or-and", swap(r"\|\|", "&&")),
    ("add-sub", swap(r"(?<![+])\+(?![+:=])", "-")),
    ("sub-add", swap(r"(?<![\-])-(?![\-:>=])", "+")),
    ("one-zero", swap(r"1'b1", "1'b0")),
    ("zero-one", swap(r"1'b0", "1'b1")),
    ("shl-shr", swap(r"(?<![<])<<(?![<=])", ">>")),
    ("shr-shl", swap(r"(?<![>])>>(?![>=])", "<<")),
    ("invert-if", invert_if),
    ("bitand-bitor", swap(r"(?<![&])&(?![&])", "|")),
    ("bitor-bitand", swap(r"(?<![|])\|(?![|])", "&")),
    ("drop-not", swap(r"[!~](?!=)", "")),
    ("const-plus-one", plus_one),
]


def split_comment(line):
    pos = line.find("//")
    return (line, "") if pos < 0 else (line[:pos], line[pos:])


def code_text(line):
    """Code of a line without its comment, with every run of whitespace made one space, so that
    a reformat leaves a row's text the same."""
    return re.sub(r"\s+", " ", split_comment(line)[0].strip())


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.split("\t")[0] == "id":
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    lines += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def candidate_lines(path, rel):
    lines = path.read_text().splitlines()
    in_assertions = False
    found = []
    for number, line in enumerate(lines, 1):
        code, _ = split_comment(line)
        if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
            in_assertions = True
        elif in_assertions and re.match(r"\s*`endif", code):
            in_assertions = False
            continue
        if in_assertions or not code.strip() or SKIP.match(code):
            continue
        found.append((rel, number, code.strip()))
    # Only text that stands once in its file, so a row is found again after its line moves
    texts = [code_text(line) for line in lines]
    return [item for item in found if texts.count(code_text(item[2])) == 1]


def added_lines(root, rel, revision):
    """Line numbers of rel that were added or changed since revision, from git diff."""
    out = subprocess.run(["git", "-C", str(root), "diff", "-U0", revision, "--", rel], check=True,
                         capture_output=True, text=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        numbers.update(range(int(start), int(start) + int(count or "1")))
    return numbers


def random_source(seed_name, path, size=1 << 20):
    """Deterministic byte stream for shuf, from SHA-256 of the seed name and a counter."""
    with open(path, "wb") as stream:
        for counter in range(size // 32):
            stream.write(hashlib.sha256(f"{seed_name}:{counter}".encode()).digest())


def shuffled(items, seed_file, scratch):
    scratch.write_text("".join(f"{i}\n" for i in range(len(items))))
    out = subprocess.run(["shuf", f"--random-source={seed_file}", str(scratch)], check=True,
                         capture_output=True, text=True).stdout.split()
    return [items[int(i)] for i in out]


def choose_fault(code, seed_name, rel, number):
    offset = int(hashlib.sha256(f"{seed_name}:{rel}:{number}".encode()).hexdigest(), 16)
    for step in range(len(OPERATORS)):
        _, apply = OPERATORS[(offset + step) % len(OPERATORS)]
        new = apply(code)
        if new is not None and new != code:
            return new
    return None


def load_test_map(path, overrides):
    """Catching tests by unit or by file path; --tests entries go ahead of the map."""
    tests = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("#")[0].split()
            if len(fields) == 2:
                tests[fields[0]] = fields[1]
    for item in overrides.split(",") if overrides else []:
        unit, test = item.split("=")
        tests[unit] = test
    return tests


def test_for_file(tests, rel):
    """A file's own entry first, then the longest unit whose name starts the file's name."""
    if rel in tests:
        return tests[rel]
    stem = Path(rel).stem
    units = [u for u in tests if "/" not in u and (stem == u or stem.startswith(u + "_"))]
    return tests[max(units, key=len)] if units else None


def draw(args):
    global WORK
    root = Path(args.root).resolve()
    WORK = root / "build" / "mutants"
    table = Path(args.table).resolve()
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    tests = load_test_map(root / "dv" / "mutant_tests.map", args.tests)
    if bool(args.units) == bool(args.files):
        sys.exit("give either --units with --count, or --files")

    # Groups of files, each with its own count (one group for --units)
    groups = []
    if args.units:
        if args.count is None:
            sys.exit("--units needs --count")
        files = []
        for unit in args.units.split(","):
            found = sorted((root / "rtl").glob(f"{unit}.sv")) + sorted((root / "rtl").glob(f"{unit}_*.sv"))
            if not found:
                sys.exit(f"no RTL file for unit {unit} under {root / 'rtl'}")
            files += [(str(path.relative_to(root)), tests.get(unit)) for path in found]
        groups.append((files, args.count))
    else:
        for item in args.files.split(","):
            rel, _, count = item.partition(":")
            if not (root / rel).is_file() or not count.isdigit():
                sys.exit(f"--files takes path:count with an existing file, not '{item}'")
            groups.append(([(rel, test_for_file(tests, rel))], int(count)))

    WORK.mkdir(parents=True, exist_ok=True)
    seed_file = WORK / "random_source.bin"
    random_source(args.seed_name, seed_file)
    picked = []
    drawn_control = drawn_datapath = 0
    for files, count in groups:
        control, datapath = [], []
        for rel, test in files:
            if not test:
                sys.exit(f"no catching test for {rel}: add it to dv/mutant_tests.map or --tests")
            changed = added_lines(root, rel, args.changed_since) if args.changed_since else None
            for rel, number, code in candidate_lines(root / rel, rel):
                if changed is not None and number not in changed:
                    continue
                if (rel, str(number)) in taken or choose_fault(code, args.seed_name, rel, number) is None:
                    continue
                (control if CONTROL.search(code) else datapath).append((rel, number, code, test))
        control = shuffled(control, seed_file, WORK / "control.idx")
        datapath = shuffled(datapath, seed_file, WORK / "datapath.idx")
        # Half of every draw in control logic, an odd row going to whichever side is behind
        half = count // 2 + (count % 2 if drawn_control <= drawn_datapath else 0)
        want_control = min(len(control), half)
        want_datapath = min(len(datapath), count - want_control)
        want_control = min(len(control), count - want_datapath)
        picked += control[:want_control] + datapath[:want_datapath]
        drawn_control += want_control
        drawn_datapath += want_datapath
        label = files[0][0] if len(files) == 1 else args.units
        print(f"{label}: candidates {len(control)} control, {len(datapath)} datapath; "
              f"drawn {want_control} control, {want_datapath} datapath")
        if want_control + want_datapath < count:
            print(f"{label}: only {want_control + want_datapath} of {count} rows could be drawn")

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for rel, number, code, test in picked:
        new = choose_fault(code, args.seed_name, rel, number)
        new_rows.append({"id": f"M{next_id:03d}", "file": rel, "line": str(number), "old": code,
                         "new": new, "test": test, "status": ""})
        next_id += 1
    for row in new_rows:
        print("\t".join(row[c] for c in COLUMNS))
    if args.dry_run:
        print("dry run: table not written")
    else:
        write_table(table, rows + new_rows)
        print(f"{len(new_rows)} rows added to {table}")
    return 0


def test_entry(root, name):
    for line in (root / "dv" / "tests.list").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#") and fields[0] == name:
            # Only a trailing "-" (no plusargs) is dropped, since "-" also stands for no top
            return fields[:-1] if fields[-1] == "-" else fields
    return None


def run_test(copy, entry, timeout):
    """Verdict of one test in a copy, and its run time in seconds (0 when it did not run).

    The build is the one that make test compiles in CI, coverage and optimization level
    included, so the baselines find their objects in the compiler cache."""
    env = dict(os.environ, TEST_TIMEOUT=str(timeout), VL_JOBS=os.environ.get("VL_JOBS", "2"),
               VL_COVERAGE="1")
    subprocess.run(["scripts/run_test.sh", *entry], cwd=copy, env=env, check=False,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    folder = copy / "build" / "test" / entry[0]
    result = folder / "result"
    seconds = folder / "run_seconds"
    return (result.read_text().strip() if result.exists() else "fail (no result)",
            int(seconds.read_text()) if seconds.exists() else 0)


def make_test_results(root):
    """Verdict and run seconds of every test of the last make test with VL_COVERAGE=1, which
    builds as run_test above does, when its stamp matches the tree. Empty otherwise."""
    folder = root / "build" / "test"
    stamp = folder / "coverage.stamp"
    if not stamp.exists():
        return {}
    digest = subprocess.run(["scripts/tree_digest.sh", "dv/tests.list"], cwd=root, check=True,
                            capture_output=True, text=True).stdout.strip()
    if stamp.read_text().strip() != digest:
        return {}
    results = {}
    for result in folder.glob("*/result"):
        seconds = result.parent / "run_seconds"
        results[result.parent.name] = (result.read_text().strip(),
                                       int(seconds.read_text()) if seconds.exists() else 0)
    return results


def fresh_copy(root, copy):
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "scripts", "syn"):
        shutil.copytree(root / folder, copy / folder)


def locate(row, lines):
    """Line of the row's old text: its own line, else the one line that holds that text.
    Whitespace runs compare equal, so a reformat moves a row and never loses it."""
    number = int(row["line"])
    old = code_text(row["old"])
    if number <= len(lines) and code_text(lines[number - 1]) == old:
        return number, "in place"
    found = [n for n, line in enumerate(lines, 1) if code_text(line) == old]
    if len(found) == 1:
        return found[0], "moved"
    return None, "line gone" if not found else f"ambiguous, {len(found)} lines match"


def verdict(result):
    """A build error, a wall-clock time-out or a check that could not run is never a kill."""
    if result == "pass":
        return "survived"
    if result.startswith(("fail (timeout", "fail (build timeout")):
        return "timeout"
    if result.startswith("fail (build"):
        return "no-build"
    if result.startswith(("fail (missing", "fail (no result", "fail (unknown kind",
                          "fail (pytest collected no tests")):
        return "not run"
    return "killed"


def mutate(root, row, copy):
    """Apply the row to a fresh copy. Returns the line used and how it was found."""
    fresh_copy(root, copy)
    target = copy / row["file"]
    if not target.exists():
        return None, "line gone"
    lines = target.read_text().splitlines(keepends=True)
    number, how = locate(row, lines)
    if number is None:
        return None, how
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return number, how


def end_processes_in(folder):
    """eqy starts its yosys runs in process groups of their own, so those left in the folder
    are ended one by one."""
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            cwd = os.readlink(entry / "cwd")
        except OSError:
            continue
        if cwd == str(folder) or cwd.startswith(str(folder) + "/"):
            try:
                os.kill(int(entry.name), signal.SIGKILL)
            except OSError:
                pass


def prove_equivalent(root, row, copy, timeout):
    """Run the unit's eqy script with the unchanged tree as gold and the mutated copy as gate."""
    script = root / "dv" / "mutants" / f"{Path(row['file']).stem}.eqy"
    if not script.exists():
        return f"no eqy script {script.relative_to(root)}"
    folder = copy / "eqy"
    folder.mkdir()
    (folder / "gold").symlink_to(root)
    (folder / "gate").symlink_to(copy)
    # eqy runs in a session of its own, so a time-out ends its yosys and solver processes too
    with open(folder / "eqy.log", "w") as log:
        proof = subprocess.Popen(["eqy", "-f", "-j", "2", "-d", "work", str(script)], cwd=folder,
                                 stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            returncode = proof.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proof.pid, signal.SIGKILL)
            proof.wait()
            end_processes_in(folder)
            return f"eqy timeout after {timeout} s"
    if returncode == 0 and (folder / "work" / "PASS").exists():
        return "proved"
    return f"eqy failed (exit {returncode}, see {os.path.relpath(folder / 'eqy.log', root)})"


def prune(copy):
    """Drop what a finished row or baseline leaves that is not a log: the simulator builds and
    eqy's work folder take up to 2 GB a row, and a CI run on a machine with little free disk
    must not fill it."""
    for obj in (copy / "build" / "test" / "_sim").glob("*/obj"):
        shutil.rmtree(obj, ignore_errors=True)
    shutil.rmtree(copy / "eqy" / "work", ignore_errors=True)


def run_row(root, row, timeout, eqy_timeout):
    started = time.time()
    try:
        outcome = run_row_in_copy(root, row, timeout, eqy_timeout)
    finally:
        prune(WORK / row["id"])
    outcome["seconds"] = time.time() - started
    return outcome


def run_row_in_copy(root, row, timeout, eqy_timeout):
    copy = WORK / row["id"]
    number, how = mutate(root, row, copy)
    if number is None:
        return {"result": how, "line": row["line"]}
    moved = "" if how == "in place" else f" (moved to line {number})"
    if row["status"].startswith("equivalent"):
        return {"result": prove_equivalent(root, row, copy, eqy_timeout), "line": str(number), "note": moved}
    entry = test_entry(root, row["test"])
    if entry is None:
        return {"result": "no test", "line": str(number)}
    return {"result": verdict(run_test(copy, entry, timeout)[0]), "line": str(number), "note": moved}


def run(args):
    global WORK
    root = Path(args.root).resolve()
    WORK = root / "build" / "mutants"
    table = Path(args.table).resolve()
    rows = [r for r in read_table(table) if not r["status"].startswith("removed")]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    if not rows:
        print(f"0 rows in {os.path.relpath(table)}: no mutant was run, so this passes nothing")
        return 1
    for tool in ("verilator", "eqy", "yosys"):
        if not shutil.which(tool):
            print(f"{tool} is not on PATH")
            return 1
    started = time.time()

    # Every catching test must pass on the unchanged RTL first. This also fills the compiler
    # cache, so the rows that follow recompile only the C++ of their mutated module. A make
    # test with coverage on this very tree has done both already, so its verdicts stand.
    earlier = make_test_results(root)

    def baseline(test):
        if earlier.get(test, ("", 0))[0] == "pass":
            return True, earlier[test][1]
        entry = test_entry(root, test)
        copy = WORK / f"baseline_{test}"
        fresh_copy(root, copy)
        result, seconds = run_test(copy, entry, args.timeout) if entry else ("no test", 0)
        prune(copy)
        return result == "pass", seconds

    tests = sorted({r["test"] for r in rows if not r["status"].startswith("equivalent")})
    failing_baseline = set()
    run_seconds = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, (passed, seconds) in zip(tests, pool.map(baseline, tests)):
            run_seconds[test] = seconds
            if not passed:
                failing_baseline.add(test)
                print(f"baseline: {test} does not pass on the unchanged RTL")
    reused = sum(1 for test in tests if earlier.get(test, ("", 0))[0] == "pass")
    print(f"baselines of {len(tests)} tests: {time.time() - started:.0f} s"
          + (f", {reused} of them passed in make test on this tree" if reused else ""))

    # A row listed as mutant:<id> in the known issues is reported as known instead of failing
    known = {}
    known_file = root / "dv" / "known_issues.list"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            fields = line.split(None, 1)
            if fields and fields[0].startswith("mutant:"):
                known[fields[0][len("mutant:"):]] = fields[1] if len(fields) > 1 else ""

    # A listed equivalent row has not been proved before, so its eqy run gets the shorter limit
    def eqy_limit(row):
        return min(args.eqy_timeout, args.known_eqy_timeout) if row["id"] in known else args.eqy_timeout

    runnable = [r for r in rows if r["test"] not in failing_baseline or r["status"].startswith("equivalent")]
    # Longest first, so that no long row starts last: the eqy proofs, then the rows of the
    # tests that ran longest on the unchanged RTL
    runnable.sort(key=lambda r: (not r["status"].startswith("equivalent"), -run_seconds.get(r["test"], 0)))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = dict(zip([r["id"] for r in runnable],
                           pool.map(lambda r: run_row(root, r, args.timeout, eqy_limit(r)), runnable)))
    for row in rows:
        results.setdefault(row["id"], {"result": "baseline fails", "line": row["line"]})


    bad = 0
    listed = []
    print(f"{'id':6} {'result':14} {'seconds':>7} {'test':24} file:line")
    for row in rows:
        outcome = results[row["id"]]
        result = outcome["result"]
        status = row["status"]
        if status.startswith("equivalent"):
            ok = result == "proved"
        elif result in ("line gone", "no-build"):
            # The table's rules let such a row leave, so it is reported and marked, not failed
            ok = True
            if args.mark:
                status = f"removed: {'does not build' if result == 'no-build' else 'line gone'}"
        else:
            ok = result == "killed" or status.startswith("waived")
        if not ok and row["id"] in known:
            listed.append(row["id"])
        elif not ok:
            bad += 1
        if args.mark and outcome["line"] != row["line"] and result not in ("line gone", "no-build"):
            row["line"] = outcome["line"]
        row["status"] = status
        note = outcome.get("note", "") + (f"  {status}" if status else "")
        if ok:
            flag = "  (listed as a known issue, take it off the list)" if row["id"] in known else ""
        else:
            flag = "  KNOWN, listed" if row["id"] in known else "  NOT CAUGHT"
        seconds = f"{outcome['seconds']:.0f}" if "seconds" in outcome else "-"
        print(f"{row['id']:6} {result:14} {seconds:>7} {row['test']:24} {row['file']}:{row['line']}{note}{flag}")
    if args.mark:
        all_rows = {r["id"]: r for r in read_table(table)}
        all_rows.update({r["id"]: r for r in rows})
        write_table(table, list(all_rows.values()))

    counts = {}
    for outcome in results.values():
        counts[outcome["result"]] = counts.get(outcome["result"], 0) + 1
    print(", ".join(f"{n} {k}" for k, n in sorted(counts.items())) + f" of {len(rows)} rows")
    gone = [r["id"] for r in rows if results[r["id"]]["result"] in ("line gone", "no-build")]
    if gone and not args.mark:
        print(f"rows to mark removed with --mark: {' '.join(gone)}")
    moved = [r["id"] for r in rows if results[r["id"]].get("note")]
    if moved and not args.mark:
        print(f"rows found on other lines, to renumber with --mark: {' '.join(moved)}")
    waivers = [r["id"] for r in read_table(table) if r["status"].startswith("waived")]
    if len(waivers) > MAX_WAIVED:
        print(f"{len(waivers)} rows waived ({' '.join(waivers)}), at most {MAX_WAIVED} allowed")
        bad += 1
    if listed:
        print(f"rows neither caught nor proved, listed as known issues: {' '.join(listed)}")
    print(f"mutants: {time.time() - started:.0f} s with {args.jobs} jobs")
    if bad:
        print(f"{bad} rows neither killed, proved equivalent nor waived, or too many waived")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_cmd = commands.add_parser("draw", help="add rows drawn with shuf")
    draw_cmd.add_argument("--units", help="comma-separated units, e.g. fm_acs,fm_est")
    draw_cmd.add_argument("--count", type=int, help="rows over all the units")
    draw_cmd.add_argument("--files", help="comma-separated path:count, e.g. rtl/fm_est_rls.sv:2")
    draw_cmd.add_argument("--seed-name", required=True)
    draw_cmd.add_argument("--tests", help="unit=test,... ahead of dv/mutant_tests.map")
    draw_cmd.add_argument("--table", default=str(TABLE))
    draw_cmd.add_argument("--root", default=str(ROOT), help="tree holding rtl/")
    draw_cmd.add_argument("--dry-run", action="store_true")
    draw_cmd.add_argument("--changed-since", help="draw only lines added or changed since this revision")
    run_cmd = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_cmd.add_argument("--ids", help="comma-separated ids")
    run_cmd.add_argument("--root", default=str(ROOT), help="tree holding rtl/, dv/ and scripts/")
    run_cmd.add_argument("--table", default=str(TABLE))
    run_cmd.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) // 2))
    run_cmd.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per test")
    run_cmd.add_argument("--eqy-timeout", type=int, default=1200, help="wall-clock seconds per eqy proof")
    run_cmd.add_argument("--known-eqy-timeout", type=int, default=300,
                         help="wall-clock seconds per eqy proof of a row listed as a known issue")
    run_cmd.add_argument("--mark", action="store_true",
                         help="renumber moved rows and mark rows that do not build or whose line is gone as removed")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
