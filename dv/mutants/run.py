#!/usr/bin/env python3
"""Mutant runner."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import sys
import time
from pathlib import Path
from types import SimpleNamespace

ROOT = Path(os.environ.get("JY_ROOT", Path(__file__).resolve().parents[2])).resolve()
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "note"]
STATUSES = {"not run", "killed", "survived", "no build", "line gone", "waived", "equivalent"}
SETTLED = {"waived", "equivalent"}
MAX_WAIVED = 2

# A mutant run may take this many times its test's time on the unchanged tree, at least
# MIN_LIMIT seconds, so that the testbench watchdog ends a stuck run before the wall clock does
LIMIT_FACTOR = 20
MIN_LIMIT = 120
COPIED_FOLDERS = ["rtl", "dv", "formal"]


def read_table(path):
    rows = []
    problems = []
    seen = set()
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            if fields != COLUMNS:
                problems.append(f"{path.name}:{number}: columns differ from {' '.join(COLUMNS)}")
            continue
        if len(fields) != len(COLUMNS):
            problems.append(f"{path.name}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
            continue
        row = dict(zip(COLUMNS, fields))
        if not row["line"].isdigit():
            problems.append(f"{path.name}:{number}: line '{row['line']}' is not a number")
            continue
        if row["status"] not in STATUSES:
            problems.append(f"{path.name}:{number}: unknown status '{row['status']}'")
            continue
        if row["id"] in seen:
            problems.append(f"{path.name}:{number}: {row['id']} is listed twice")
            continue
        if row["old"] == row["new"]:
            problems.append(f"{path.name}:{number}: {row['id']} changes nothing")
            continue
        seen.add(row["id"])
        rows.append(row)
    return rows, problems


def read_units(path):
    units = set()
    for text in path.read_text().splitlines():
        words = text.split("#", 1)[0].split()
        units.update(words)
    return units


def locate(row, root):
    """Find the row's line in a tree, at its number or, after edits above it, once elsewhere."""
    path = root / row["file"]
    if not path.is_file():
        return None, "file gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].rstrip("\n") == row["old"]:
        return number, ""
    matches = [index + 1 for index, text in enumerate(lines) if text.rstrip("\n") == row["old"]]
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0]}"
    if matches:
        return None, f"old text found {len(matches)} times, set the line number in the row"
    return None, "old text not found"


def make_copy(root, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED_FOLDERS:
        shutil.copytree(root / name, folder / name, symlinks=True)


def apply_change(row, folder, number):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    ending = "\n" if lines[number - 1].endswith("\n") else ""
    lines[number - 1] = row["new"] + ending
    path.write_text("".join(lines))


def simulate(test, copy, args, timeout):
    """Run one test on a copy through the regression runner; return outcome, detail and time."""
    options = SimpleNamespace(
        sim_cmd=f"JY_ROOT={shlex.quote(str(copy))} " + args.sim_cmd,
        error_re=args.error_re,
        build=copy / "sim",
        timeout=timeout,
    )
    verdict, detail, elapsed, _ = run_tests.run_test(test, options, copy)
    if verdict == "PASS":
        return "passed", "", elapsed
    log = copy / "sim" / test.name / "run.log"
    text = log.read_text(errors="replace").splitlines()[1:] if log.is_file() else []
    text = [line.replace(f"{copy}/", "") for line in text]
    failure = next((line for line in text if args.check_error_re.search(line)), None)

    # Count a run stopped by the wall clock as undecided, even after a failed check
    if detail.startswith("timeout"):
        if failure is not None:
            detail += f", after {failure.strip()[:80]}"
        return "timeout", detail, elapsed
    if failure is not None:
        return "failed", failure.strip()[:100], elapsed
    build_error = next((line for line in text if args.build_error_re.search(line)), None)
    if build_error is not None:
        return "no build", build_error.strip()[:100], elapsed
    return ("crash" if detail.startswith("exit status") else "no verdict"), detail, elapsed


def run_mutant(row, test, args, timeout):
    folder = args.build / "run" / row["id"]
    make_copy(ROOT, folder)
    number, where = locate(row, folder)
    if number is None:
        # A text found several times needs the line number, so it is not written to the table
        verdict = "ambiguous" if where.startswith("old text found") else "line gone"
        return verdict, where, 0.0
    apply_change(row, folder, number)
    outcome, detail, elapsed = simulate(test, folder, args, timeout)
    verdict = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    if where:
        detail = f"{where}; {detail}" if detail else where
    if verdict in {"killed", "survived"} and not args.keep:
        for name in COPIED_FOLDERS:
            shutil.rmtree(folder / name)
    return verdict, detail, elapsed


def write_statuses(path, results):
    out = []
    for text in path.read_text().splitlines():
        fields = text.split("\t")
        if not text.startswith("#") and len(fields) == len(COLUMNS) and fields[0] in results:
            verdict = results[fields[0]]
            if verdict in {"killed", "survived", "no build", "line gone"} and fields[9] not in SETTLED:
                fields[9] = verdict
            text = "\t".join(fields)
        out.append(text)
    path.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the mutant table")
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--units", type=Path, default=ROOT / "dv/mutants/units_in_ci.txt")
    parser.add_argument("--tests", type=Path, default=ROOT / "dv/tests/tests.txt")
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--error-pattern", required=True,
                        help="any simulator line that fails a test")
    parser.add_argument("--check-error-pattern", required=True,
                        help="a failed check, assertion or watchdog in a running test")
    parser.add_argument("--build-error-pattern", required=True,
                        help="a failed compile or elaboration")
    parser.add_argument("--build", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="upper bound in seconds per run")
    parser.add_argument("--only", default="", help="run only mutants whose id matches")
    parser.add_argument("--update", action="store_true", help="write the outcomes into the table")
    parser.add_argument("--keep", action="store_true", help="keep the copies of every mutant")
    args = parser.parse_args()
    args.error_re = re.compile(args.error_pattern)
    args.check_error_re = re.compile(args.check_error_pattern)
    args.build_error_re = re.compile(args.build_error_pattern)
    args.build = args.build.resolve()
    start = time.monotonic()

    # Read the table, the units in CI and the tests
    for path in (args.table, args.units, args.tests):
        if not path.is_file():
            print(f"mutants: {path} not found")
            print("0 killed, 0 survived, 0 not run, 1 undecided")
            return 1
    rows, problems = read_table(args.table)
    units = read_units(args.units)
    tests, test_problems = run_tests.read_tests(args.tests)
    tests = {test.name: test for test in tests}
    problems += test_problems
    waived = [row for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} waived mutants, at most {MAX_WAIVED} are allowed")
    problems += [f"{row['id']} is waived without a reason" for row in waived if not row["note"].strip()]
    problems += [f"{row['id']} is marked equivalent without its proof" for row in rows
                 if row["status"] == "equivalent" and not row["note"].strip()]
    if not rows:
        problems.append(f"{args.table.name} holds no mutants")
    if not units:
        problems.append(f"{args.units.name} names no unit")
    for unit in sorted(units - {row["unit"] for row in rows}):
        problems.append(f"unit '{unit}' of {args.units.name} has no mutants in the table")
    for row in rows:
        if row["unit"] in units and row["test"] not in tests:
            problems.append(f"{row['id']} names test '{row['test']}', which tests.txt does not list")
    for problem in problems:
        print(f"mutants: {problem}")
    if problems:
        print(f"0 killed, 0 survived, {len(rows)} not run, {len(rows)} undecided")
        return 1

    selected = [row for row in rows if row["unit"] in units and re.search(args.only, row["id"])]
    skipped = [row for row in rows if row not in selected]
    # Refuse a selection that names no row, so a mistyped pattern never passes
    if not selected:
        print(f"mutants: no row of the units in CI matches '{args.only}'")
        print(f"0 killed, 0 survived, {len(rows)} not run, 0 undecided")
        return 1
    print(f"mutants: {len(rows)} in the table, {len(selected)} to run for units "
          f"{' '.join(sorted(units)) or '(none)'}, {args.jobs} jobs")
    sys.stdout.flush()

    # Run each named test once on an unchanged copy
    slots = run_tests.Slots()
    reference = args.build / "reference"
    make_copy(ROOT, reference)
    needed = sorted({row["test"] for row in selected})
    limits = {}
    broken = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(slots.call, simulate, tests[name], reference, args, args.timeout): name
                   for name in needed}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            outcome, detail, elapsed = future.result()
            limit = f", mutants stop after {min(args.timeout, max(MIN_LIMIT, int(LIMIT_FACTOR * elapsed)))} s"
            print(f"mutants: reference {name} {outcome} in {elapsed:.1f} s"
                  + (limit if outcome == "passed" else f" ({detail})"))
            if outcome == "passed":
                limits[name] = min(args.timeout, max(MIN_LIMIT, int(LIMIT_FACTOR * elapsed)))
            else:
                broken[name] = outcome
    sys.stdout.flush()

    # Run the mutants, each on its own copy
    results = {}
    details = {}
    runnable = [row for row in selected if row["test"] not in broken]
    for row in selected:
        if row["test"] in broken:
            results[row["id"]] = "undecided"
            details[row["id"]] = f"{row['test']} fails on the unchanged tree"
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(slots.call, run_mutant, row, tests[row["test"]], args, limits[row["test"]]): row
                   for row in runnable}
        for done, future in enumerate(concurrent.futures.as_completed(futures), start=1):
            row = futures[future]
            try:
                verdict, detail, elapsed = future.result()
            except Exception as error:  # noqa: BLE001
                verdict, detail, elapsed = "crash", f"runner error: {error}", 0.0
            results[row["id"]] = verdict
            details[row["id"]] = detail
            label = verdict.upper()
            if verdict == "survived" and row["status"] in SETTLED:
                label = row["status"].upper()
            note = f" ({detail})" if detail else ""
            print(f"[{done}/{len(runnable)}] {label:9} {row['id']} {row['unit']} {row['test']} "
                  f"{row['file']}:{row['line']} {row['operator']} {elapsed:.1f} s{note}")
            sys.stdout.flush()

    # Sort the outcomes
    killed = [row for row in selected if results[row["id"]] == "killed"]
    survived = [row for row in selected if results[row["id"]] == "survived"]
    open_survivors = [row for row in survived if row["status"] not in SETTLED]
    undecided = [row for row in selected if results[row["id"]] not in {"killed", "survived"}]
    if open_survivors:
        print(f"survived ({len(open_survivors)}), each needs a new test or an equivalence proof:")
        for row in open_survivors:
            print(f"  {row['id']} {row['file']}:{row['line']} {row['old'].strip()}  ->  "
                  f"{row['new'].strip()}")
    if undecided:
        print(f"undecided ({len(undecided)}):")
        for row in undecided:
            hint = ""
            if results[row["id"]] in {"no build", "line gone"}:
                hint = ", take the row out of the table"
            print(f"  {row['id']} {results[row['id']]}: {details[row['id']]}{hint}")
    if args.update:
        write_statuses(args.table, results)
        print(f"mutants: outcomes written to {args.table}")
    print(f"mutants: done in {time.monotonic() - start:.0f} s, logs in {args.build / 'run'}")
    print(f"{len(killed)} killed, {len(survived)} survived, {len(skipped)} not run"
          + (f", {len(undecided)} undecided" if undecided else ""))
    return 1 if open_survivors or undecided else 0


if __name__ == "__main__":
    sys.exit(main())
