#!/usr/bin/env python3
"""Regression runner."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

PASS_LINE = "TEST PASSED"
FIGURE_RE = re.compile(r"measure: (.*: (?:PASS|FAIL))$")


class Test:
    def __init__(self, name, filelist, top, seed, plusargs, c_files, line, libraries=()):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.c_files = c_files
        self.line = line
        self.libraries = list(libraries)


def read_tests(path):
    tests = []
    problems = []
    names = set()
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        words = text.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path.name}:{number}"
        if len(words) < 4:
            problems.append(f"{where}: expected <name> <filelist> <top> <seed>")
            continue
        name, filelist, top, seed = words[:4]
        if not seed.isdigit():
            problems.append(f"{where}: seed '{seed}' is not a number")
            continue
        # Pass the seed to the testbench too, which seeds its own random streams from it
        plusargs = [f"+seed={seed}"]
        c_files = []
        libraries = []
        for word in words[4:]:
            if word.startswith("+"):
                plusargs.append(word)
            elif word.startswith("c:"):
                c_files.append(word[2:])
            elif word.startswith("l:"):
                libraries.append(word[2:])
            else:
                problems.append(f"{where}: '{word}' is neither +plusarg, c:file nor l:library")
        if name in names:
            problems.append(f"{where}: test '{name}' is listed twice")
        names.add(name)
        tests.append(Test(name, filelist, top, seed, plusargs, c_files, number, libraries))
    return tests, problems


def read_known_issues(path):
    known = {}
    if not path.exists():
        return known
    for text in path.read_text().splitlines():
        words = text.split("#", 1)[0].strip()
        if not words:
            continue
        name, _, reason = words.partition(" ")
        known[name] = reason.strip() or "no reason given"
    return known


def shared_library(name):
    """Path of a system shared library without its .so, as -sv_lib of IEEE 1800 Annex J takes it."""
    compiler = os.environ.get("CC", "gcc")
    try:
        found = subprocess.run([compiler, f"-print-file-name=lib{name}.so"], capture_output=True,
                               text=True, check=False).stdout.strip()
    except OSError:
        return None
    return found[:-len(".so")] if os.path.isabs(found) and os.path.isfile(found) else None


def run_test(test, args, root):
    work = args.build / test.name
    work.mkdir(parents=True, exist_ok=True)
    log_path = work / "run.log"

    # Check inputs before starting the simulator
    missing = [
        path
        for path in [test.filelist] + test.c_files
        if not (root / path).is_file()
    ]
    if missing:
        log_path.write_text("missing file: " + ", ".join(missing) + "\n")
        return "FAIL", "missing " + ", ".join(missing), 0.0
    libraries = [shared_library(name) for name in test.libraries]
    if None in libraries:
        absent = [name for name, path in zip(test.libraries, libraries) if path is None]
        log_path.write_text("missing library: " + ", ".join(absent) + "\n")
        return "FAIL", "missing library " + ", ".join(absent), 0.0

    fields = {
        "filelist": shlex.quote(str(root / test.filelist)),
        "top": shlex.quote(test.top),
        "seed": test.seed,
        "plusargs": " ".join(shlex.quote(arg) for arg in test.plusargs),
        "cfiles": " ".join([shlex.quote(str(root / path)) for path in test.c_files]
                           + [f"-sv_lib {shlex.quote(path)}" for path in libraries]),
        "work": shlex.quote(str(work)),
    }
    command = args.sim_cmd.format(**fields)

    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=work,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            # Kill the whole group, since the simulator may fork its compiler
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "FAIL", f"timeout after {args.timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start

    text = log_path.read_text(errors="replace")
    error_line = next(
        (line for line in text.splitlines()[1:] if args.error_re.search(line)), None
    )
    if status != 0:
        return "FAIL", f"exit status {status}", elapsed
    if error_line is not None:
        return "FAIL", "error: " + error_line.strip()[:120], elapsed
    if PASS_LINE not in text:
        return "FAIL", f"no '{PASS_LINE}' line", elapsed
    return "PASS", "", elapsed


def target_figures(log_path):
    """Lines of a test log that give a measured figure against its target."""
    if not log_path.is_file():
        return []
    figures = []
    for line in log_path.read_text(errors="replace").splitlines():
        match = FIGURE_RE.search(line)
        if match:
            figures.append(match.group(1))
    return figures


def main():
    parser = argparse.ArgumentParser(description="Run the tests of tests.txt")
    parser.add_argument("--sim-cmd", required=True,
                        help="simulator command with {filelist} {top} {seed} "
                             "{plusargs} {cfiles} {work}")
    parser.add_argument("--error-pattern", required=True,
                        help="regular expression of a simulator error line")
    parser.add_argument("--tests", type=Path, default=Path("dv/tests/tests.txt"))
    parser.add_argument("--known", type=Path, default=Path("dv/tests/known_issues.txt"))
    parser.add_argument("--build", type=Path, default=Path("build/tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--only", default="", help="run only tests whose name matches")
    args = parser.parse_args()

    root = Path(os.environ.get("JY_ROOT", Path(__file__).resolve().parent.parent))
    args.error_re = re.compile(args.error_pattern)
    args.build = args.build.resolve()

    # Read the lists
    if not args.tests.is_file():
        print(f"run_tests: {args.tests} not found")
        print("0 passed, 1 failed")
        return 1
    tests, problems = read_tests(args.tests)
    known = read_known_issues(args.known)
    for problem in problems:
        print(f"run_tests: {problem}")
    if args.only:
        tests = [test for test in tests if re.search(args.only, test.name)]
    # Names with a colon, and coverage lines, list issues other than a failing test
    for name in sorted(set(known) - {test.name for test in tests}):
        if not args.only and ":" not in name and not name.startswith("coverage"):
            print(f"run_tests: known issue '{name}' names no test")

    print(f"run_tests: {len(tests)} tests, {args.jobs} jobs, "
          f"{args.timeout} s limit, logs in {args.build}")
    sys.stdout.flush()

    # Run in parallel and report each result as it ends
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_test, test, args, root): test for test in tests}
        for done, future in enumerate(concurrent.futures.as_completed(futures), start=1):
            test = futures[future]
            try:
                verdict, detail, elapsed = future.result()
            except Exception as error:  # noqa: BLE001
                verdict, detail, elapsed = "FAIL", f"runner error: {error}", 0.0
            results[test.name] = (verdict, detail)
            label = verdict
            if test.name in known:
                label = "KNOWN" if verdict == "FAIL" else "FIXED"
            note = f" ({detail})" if detail else ""
            print(f"[{done}/{len(tests)}] {label:5} {test.name} {elapsed:.1f} s{note}")
            for figure in target_figures(args.build / test.name / "run.log"):
                print(f"    {test.name}: {figure}")
            sys.stdout.flush()

    # Sort into passed, failed and known
    passed = [name for name, (verdict, _) in results.items() if verdict == "PASS"]
    failed = [name for name, (verdict, _) in results.items()
              if verdict == "FAIL" and name not in known]
    known_failed = [name for name, (verdict, _) in results.items()
                    if verdict == "FAIL" and name in known]
    fixed = [name for name in passed if name in known]

    if known_failed:
        print(f"known failures ({len(known_failed)}):")
        for name in sorted(known_failed):
            print(f"  {name}: {known[name]}")
    if fixed:
        print(f"known issues that now pass ({len(fixed)}), take them off the list:")
        for name in sorted(fixed):
            print(f"  {name}")
    if failed:
        print(f"failed ({len(failed)}):")
        for name in sorted(failed):
            print(f"  {name}: {results[name][1]} (log {args.build / name / 'run.log'})")
    failed_count = len(failed) + len(problems)
    print(f"{len(passed)} passed, {failed_count} failed")
    return 1 if failed_count else 0


if __name__ == "__main__":
    sys.exit(main())
