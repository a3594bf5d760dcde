#!/usr/bin/env python3
"""Coverage test set."""

import argparse
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_coverage import build_name, collect, is_rtl, read_cover_points  # noqa: E402
from run_tests import read_tests  # noqa: E402

HEADER = """\
# Tests that make coverage runs. Written by dv/coverage/rank.py from a coverage run of every
# test (make coverage-all) on commit {commit}: these {kept} of {total} tests reach every
# line, branch and cover point of the RTL that all {total} reached in that run, in
# {kept_seconds:.0f} s of the {total_seconds:.0f} s of test runs and {builds_kept} of the {builds_total}
# builds. Each line gives a test and its seconds in that run, which order the builds. Do not
# edit by hand: run make coverage-all, then make coverage-rank.
"""


def read_times(path):
    """Seconds of each build and test of the run, from its times.txt."""
    builds, tests = {}, {}
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        words = text.split()
        if not words:
            continue
        if len(words) != 3 or words[0] not in ("build", "test"):
            raise ValueError(f"{path}:{number}: unparsed line")
        (builds if words[0] == "build" else tests)[words[1]] = float(words[2])
    return builds, tests


def main():
    parser = argparse.ArgumentParser(description="Choose the coverage test set from a full run")
    parser.add_argument("--tests", type=Path, required=True)
    parser.add_argument("--cover-points", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True, help="folder of a coverage run of every test")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    root = Path(os.environ.get("JY_ROOT", Path(__file__).resolve().parent.parent.parent)).resolve()

    # Read the run, which must hold every test of the list
    tests, problems = read_tests(args.tests)
    cover_points, cover_problems = read_cover_points(args.cover_points)
    if problems + cover_problems:
        print("\n".join(problems + cover_problems))
        return 1
    times_path = args.build / "times.txt"
    if not times_path.is_file():
        print(f"rank: {times_path} not found; run make coverage-all first")
        return 1
    build_seconds, test_seconds = read_times(times_path)
    missing = [test.name for test in tests if test.name not in test_seconds]
    if missing:
        print(f"rank: the run did not run {len(missing)} tests of the list, such as {missing[0]}; "
              "run make coverage-all")
        return 1

    # Take the RTL points that each test reached
    reached = {}
    build_of = {}
    for test in tests:
        build = build_name(test.filelist, test.top)
        build_of[test.name] = build
        data = args.build / build / "runs" / test.name / "coverage.dat"
        if not data.is_file():
            print(f"rank: {test.name} left no coverage data, so it is left out")
            continue
        points = collect([data], root)
        reached[test.name] = {key for key, point in points.items() if point.count and is_rtl(point.path)}
    print(f"rank: {len(reached)} tests with coverage data")

    # Count how many tests reach each point
    reach_count = {}
    for keys in reached.values():
        for key in keys:
            reach_count[key] = reach_count.get(key, 0) + 1
    kept = set(reached)
    forced = {name for name, _, _, _ in cover_points}

    def drop(names):
        for name in names:
            kept.discard(name)
            for key in reached[name]:
                reach_count[key] -= 1

    def can_drop(names):
        lost = {}
        for name in names:
            for key in reached[name]:
                lost[key] = lost.get(key, 0) + 1
        return all(reach_count[key] > count for key, count in lost.items())

    # Drop whole builds first, the longest to build first, then single tests, the longest first
    builds = sorted({build_of[name] for name in reached}, key=lambda build: -build_seconds.get(build, 0.0))
    for build in builds:
        members = [name for name in kept if build_of[name] == build]
        if members and not forced & set(members) and can_drop(members):
            drop(members)
            print(f"rank: build {build} left out ({len(members)} tests)")
    for name in sorted(kept, key=lambda name: -test_seconds.get(name, 0.0)):
        if name not in forced and can_drop([name]):
            drop([name])

    # Check that the set reaches what the whole run reached
    union_all = set().union(*reached.values())
    union_kept = set().union(*(reached[name] for name in kept))
    if union_all != union_kept:
        print(f"rank: the set misses {len(union_all - union_kept)} points")
        return 1

    # Write the set in the order of the test list
    commit = subprocess.run(["git", "-C", str(root), "rev-parse", "--short", "HEAD"],
                            capture_output=True, text=True, check=False).stdout.strip() or "unknown"
    builds_kept = {build_of[name] for name in kept}
    text = HEADER.format(commit=commit, kept=len(kept), total=len(reached),
                         kept_seconds=sum(test_seconds.get(name, 0.0) for name in kept),
                         total_seconds=sum(test_seconds.values()),
                         builds_kept=len(builds_kept), builds_total=len(build_seconds))
    width = max(len(name) for name in kept)
    text += "".join(f"{test.name:{width}} {test_seconds.get(test.name, 0.0):7.1f}\n"
                    for test in tests if test.name in kept)
    args.out.write_text(text)
    print(f"rank: {len(kept)} of {len(reached)} tests in {len(builds_kept)} builds reach all "
          f"{len(union_all)} reached points; written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
