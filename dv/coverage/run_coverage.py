#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL under Verilator."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import Slots, read_known_issues, read_tests  # noqa: E402

PASS_LINE = "TEST PASSED"
ERROR_RE = re.compile(r"^(\[\d+\] )?%(Error|Fatal)")
TARGET = 90.0

# RTL that counts: rtl/ less the macro simulation models, which are testbench-side
RTL_DIR = "rtl/"
MODEL_DIRS = ("rtl/common/macros/",)

# Builds with at least this many tests are compiled for speed, the rest for build time
FAST_BUILD_TESTS = 4

# Verilator's statement reordering spends most of the conversion on the unrolled loops of the
# link encryption units (126 of 145 s for the receive unit's bench), so it is turned off. It
# changes no result, only the order of independent statements in the generated code.
VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "-fno-reorder",
    "-Wno-TIMESCALEMOD",
    "-Wno-fatal",
]

# Peak memory of one build of a top-level bench, which sets how many builds may run at once
BUILD_MEMORY_GB = 6

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text)
        sys.stdout.flush()


class Build:
    def __init__(self, name, filelist, top, tests):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.tests = tests
        self.status = "PENDING"
        self.detail = ""
        self.seconds = 0.0


def build_name(filelist, top):
    path = Path(filelist)
    return re.sub(r"[^A-Za-z0-9_]", "_", f"{path.parent.name}_{path.stem}_{top}")


def run_command(command, cwd, log_path, timeout, env=None):
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(
            command,
            cwd=cwd,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            env=env,
        )
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # Kill the group, since the build forks make and the compiler
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, time.monotonic() - start
    return status, time.monotonic() - start


def compile_build(build, args, root):
    work = args.build / build.name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    c_files = sorted({path for test in build.tests for path in test.c_files})
    missing = [path for path in [build.filelist] + c_files if not (root / path).is_file()]
    if missing:
        return "FAIL", "missing " + ", ".join(missing), 0.0

    # Trade simulation speed for build time where few tests use the build
    level = "-O1" if len(build.tests) >= FAST_BUILD_TESTS else "-O0"
    make_flags = f"OPT_FAST={level} OPT_GLOBAL={level} OPT_SLOW=-O0"
    env = dict(os.environ, JY_ROOT=str(root))

    # Share the objects that every build compiles alike (Verilator's runtime and the C model)
    if args.ccache:
        make_flags += f" OBJCACHE={args.ccache}"
        env["CCACHE_DIR"] = str(args.build / ".ccache")
    command = [args.verilator] + VERILATOR_FLAGS + [
        "-f", str(root / build.filelist),
        "--top-module", build.top,
        "-Mdir", str(work / "obj"),
        "-o", "sim",
        "-j", "1",
        "-MAKEFLAGS", make_flags,
    ] + [str(root / path) for path in c_files]
    libraries = sorted({name for test in build.tests for name in test.libraries})
    if libraries:
        command += ["-LDFLAGS", " ".join(f"-l{name}" for name in libraries)]
    status, elapsed = run_command(command, work, work / "build.log", args.build_timeout, env)
    if status is None:
        return "FAIL", f"build timeout after {args.build_timeout} s", elapsed
    if status != 0 or not (work / "obj" / "sim").is_file():
        return "FAIL", f"build exit status {status}", elapsed
    return "PASS", "", elapsed


def run_test(test, build, args):
    work = args.build / build.name / "runs" / test.name
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    if data.exists():
        data.unlink()
    command = [str(args.build / build.name / "obj" / "sim"), f"+verilator+seed+{test.seed}"]
    command += test.plusargs + [f"+verilator+coverage+file+{data}"]
    status, elapsed = run_command(command, work, work / "run.log", args.timeout)
    if status is None:
        return "FAIL", f"timeout after {args.timeout} s", elapsed
    text = (work / "run.log").read_text(errors="replace")
    error_line = next((line for line in text.splitlines()[1:] if ERROR_RE.search(line)), None)
    if status != 0:
        return "FAIL", f"exit status {status}", elapsed
    if error_line is not None:
        return "FAIL", "error: " + error_line.strip()[:120], elapsed
    if PASS_LINE not in text:
        return "FAIL", f"no '{PASS_LINE}' line", elapsed
    if not data.is_file():
        return "FAIL", "no coverage data written", elapsed
    return "PASS", "", elapsed


# Coverage data ------------------------------------------------------------------------------

def read_points(path):
    """Yield the fields and count of each point of a Verilator coverage file."""
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t", "o", "h", "n"):
            if key not in fields:
                raise ValueError(f"{path}:{number}: point without '{key}'")
        yield fields, int(match.group(2))


def line_set(text, own_line):
    if not text:
        return {own_line}
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


class Point:
    def __init__(self, path, line, kind, comment, lines):
        self.path = path
        self.line = line
        self.kind = kind
        self.comment = comment
        self.lines = lines
        self.count = 0
        self.excluded = None


def collect(build_files, root):
    """Merge the points of every build into one table keyed by source position.

    Verilator numbers points per module, so the same point can carry another number in
    another build or parameter set. Points are therefore matched by file, line, kind,
    comment and their order among the points of that line in one module.
    """
    points = {}
    root_text = str(root) + "/"
    for data in build_files:
        groups = {}
        for fields, count in read_points(data):
            path = fields["f"]
            if path.startswith(root_text):
                path = path[len(root_text):]
            line = int(fields["l"])
            group = (fields.get("page", ""), fields["h"], path, line, fields["t"], fields["o"])
            groups.setdefault(group, []).append((int(fields["n"]), line_set(fields.get("S", ""), line), count))
        for (_, _, path, line, kind, comment), members in groups.items():
            for rank, (_, lines, count) in enumerate(sorted(members, key=lambda member: member[0])):
                key = (path, line, kind, comment, rank)
                point = points.get(key)
                if point is None:
                    point = points[key] = Point(path, line, kind, comment, lines)
                point.lines |= lines
                point.count += count
    return points


def is_rtl(path):
    return path.startswith(RTL_DIR) and not path.startswith(MODEL_DIRS)


# Exclusions ---------------------------------------------------------------------------------

class Exclusion:
    def __init__(self, path, kind, comment, text, reason, where):
        self.path = path
        self.kind = kind
        self.comment = comment
        self.text = text
        self.reason = reason
        self.where = where
        self.line = None
        self.last = None
        self.used = 0
        self.reached = 0

    def label(self):
        return self.kind + (":" + self.comment if self.comment else "")

    def span(self):
        return f"{self.line}" if self.last == self.line else f"{self.line}-{self.last}"


def read_exclusions(path, root):
    """Read 'file | kind | text of the line | reason' entries.

    Kinds: line[:N] excludes N lines from the matched one, block:N the lines and branch
    points of N lines, branch[:comment] the branch points of the matched line, and
    function every line and branch through endfunction.
    """
    exclusions = []
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"{path.name}:{number}"
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 4 or not all(parts):
            problems.append(f"{where}: expected 'file | kind | line text | reason'")
            continue
        file, kind, snippet, reason = parts
        kind, _, comment = kind.partition(":")
        counted = kind in ("line", "block")
        if (kind not in ("line", "block", "branch", "function") or (counted and comment and not comment.isdigit())
                or (kind == "block" and not comment)):
            problems.append(f"{where}: kind '{parts[1]}' is not line[:N], block:N, branch[:comment] or function")
            continue
        source = root / file
        if not source.is_file():
            problems.append(f"{where}: {file} not found")
            continue
        text_lines = source.read_text().splitlines()
        matches = [index for index, line in enumerate(text_lines, start=1) if snippet in line]
        if len(matches) != 1:
            problems.append(f"{where}: '{snippet}' matches {len(matches)} lines of {file}, not one")
            continue
        exclusion = Exclusion(file, kind, comment, snippet, reason, where)
        exclusion.line = exclusion.last = matches[0]
        if counted and comment:
            exclusion.last = exclusion.line + int(comment) - 1
        if kind == "function":
            ends = [index for index in range(exclusion.line, len(text_lines) + 1)
                    if re.match(r"\s*endfunction\b", text_lines[index - 1])]
            if "function" not in snippet or not ends:
                problems.append(f"{where}: '{snippet}' does not open a function")
                continue
            exclusion.last = ends[0]
        exclusions.append(exclusion)
    return exclusions, problems


def apply_exclusions(points, exclusions):
    excluded_lines = {}
    for exclusion in exclusions:
        if exclusion.kind in ("line", "block", "function"):
            for line in range(exclusion.line, exclusion.last + 1):
                excluded_lines[(exclusion.path, line)] = exclusion
        if exclusion.kind == "line":
            continue
        for point in points.values():
            if (point.kind == "branch" and point.path == exclusion.path
                    and exclusion.line <= point.line <= exclusion.last
                    and (exclusion.kind in ("block", "function") or not exclusion.comment
                         or point.comment == exclusion.comment)):
                point.excluded = exclusion
                exclusion.used += 1
                exclusion.reached += point.count > 0
    return excluded_lines


def figures(points, excluded_lines):
    """Return per-file line and branch counts and the missed positions."""
    units = {}
    line_hits = {}
    for point in points.values():
        if not is_rtl(point.path) or point.kind not in ("line", "branch"):
            continue
        unit = units.setdefault(point.path, {"lines": [0, 0], "branches": [0, 0],
                                             "missed_lines": [], "missed_branches": []})
        for line in point.lines:
            key = (point.path, line)
            line_hits[key] = line_hits.get(key, False) or point.count > 0
        if point.kind == "branch" and point.excluded is None:
            unit["branches"][1] += 1
            if point.count > 0:
                unit["branches"][0] += 1
            else:
                unit["missed_branches"].append(f"{point.line}:{point.comment}")
    for (path, line), hit in sorted(line_hits.items()):
        exclusion = excluded_lines.get((path, line))
        if exclusion is not None:
            exclusion.used += 1
            exclusion.reached += hit
            continue
        unit = units[path]
        unit["lines"][1] += 1
        if hit:
            unit["lines"][0] += 1
        else:
            unit["missed_lines"].append(line)
    return units


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(low) if low == high else f"{low}-{high}" for low, high in spans)


# Test set -----------------------------------------------------------------------------------

def read_set(path, tests):
    """Tests to run, a name and its seconds in the run that chose it on each line.

    Returns the seconds by name; a name that is not in the test list is a problem.
    """
    if not path.is_file():
        return {}, [f"{path} not found"]
    known_names = {test.name for test in tests}
    chosen = {}
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        words = text.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path.name}:{number}"
        if len(words) > 2:
            problems.append(f"{where}: expected <test> [seconds]")
            continue
        try:
            seconds = float(words[1]) if len(words) == 2 else 0.0
        except ValueError:
            problems.append(f"{where}: '{words[1]}' is not a number of seconds")
            continue
        if words[0] not in known_names:
            problems.append(f"{where}: test {words[0]} is not in the test list")
        chosen[words[0]] = seconds
    if not chosen:
        problems.append(f"{path} names no test")
    return chosen, problems


def memory_gb():
    """Total memory of the machine in whole GB, from /proc/meminfo."""
    try:
        for text in Path("/proc/meminfo").read_text().splitlines():
            if text.startswith("MemTotal:"):
                return int(text.split()[1]) // (1024 * 1024)
    except (OSError, ValueError, IndexError):
        pass
    return BUILD_MEMORY_GB


# Cover points -------------------------------------------------------------------------------

def read_cover_points(path):
    """Read 'test | pattern | description' entries; the pattern's first group is the count."""
    entries = []
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        where = f"{path.name}:{number}"
        if len(parts) != 3 or not all(parts):
            problems.append(f"{where}: expected 'test | pattern | description'")
            continue
        try:
            pattern = re.compile(parts[1])
        except re.error as error:
            problems.append(f"{where}: bad pattern: {error}")
            continue
        if pattern.groups < 1:
            problems.append(f"{where}: the pattern captures no count")
            continue
        entries.append((parts[0], pattern, parts[2], where))
    return entries, problems


def count_cover_point(log_path, pattern):
    if not log_path.is_file():
        return None
    counts = [int(match.group(1)) for match in
              (pattern.search(line) for line in log_path.read_text(errors="replace").splitlines())
              if match]
    return max(counts) if counts else None


# Main ---------------------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Coverage of the RTL under Verilator")
    parser.add_argument("--tests", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--cover-points", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=1200, help="seconds per build")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="builds at once, half the jobs unless given")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--only", default="", help="run only tests whose name matches")
    parser.add_argument("--set", type=Path, default=None,
                        help="run only the tests named in this file, one a line")
    args = parser.parse_args()

    started = time.monotonic()
    root = Path(os.environ.get("JY_ROOT", Path(__file__).resolve().parent.parent.parent)).resolve()
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    failures = []

    # Check the tools and read the lists
    for tool in (args.verilator, "verilator_coverage"):
        if shutil.which(tool) is None:
            say(f"coverage: {tool} is not on PATH")
            return 1
    for path in (args.tests, args.exclusions, args.cover_points):
        if not path.is_file():
            say(f"coverage: {path} not found")
            return 1
    args.ccache = shutil.which("ccache")
    if args.ccache is None:
        say("coverage: ccache is not on PATH, so every build compiles Verilator's runtime again")
    tests, problems = read_tests(args.tests)
    known = read_known_issues(args.known)
    # Take lines "coverage:<test>" as known failures of that test in this run only
    for name in list(known):
        if name.startswith("coverage:"):
            known[name.split(":", 1)[1]] = known.pop(name)
    exclusions, exclusion_problems = read_exclusions(args.exclusions, root)
    cover_points, cover_problems = read_cover_points(args.cover_points)
    failures += problems + exclusion_problems + cover_problems
    all_tests = len(tests)
    seconds = {}
    if args.set is not None:
        chosen, set_problems = read_set(args.set, tests)
        seconds = chosen
        failures += set_problems
        tests = [test for test in tests if test.name in chosen]
    if args.only:
        tests = [test for test in tests if re.search(args.only, test.name)]

    # Group the tests by build
    builds = {}
    for test in tests:
        name = build_name(test.filelist, test.top)
        if name not in builds:
            builds[name] = Build(name, test.filelist, test.top, [])
        builds[name].tests.append(test)
    say(f"coverage: {len(tests)} of {all_tests} tests in {len(builds)} builds, {args.jobs} jobs, "
        f"output in {args.build}")

    # Compile each build and run its tests as soon as it is ready, largest builds first
    results = {}
    # Start the top-level benches first, and among them those whose longest test took longest
    # in the run that chose the set, since that test ends the build's share of the run
    order = sorted(builds.values(), key=lambda build: (build.top != "tb",
                                                       -max(seconds.get(test.name, 0.0) for test in build.tests),
                                                       -len(build.tests)))
    # Hold the number of Verilator builds at once below the job count and within the memory,
    # because a build of the top-level bench with the link encryption units needs up to about
    # 4 GB, and a build that runs out of memory fails the target. Threads are cheap, so there is
    # one per build and test waiting, and the job slots and this limit decide what runs.
    slots = Slots()
    build_jobs = args.build_jobs
    if build_jobs <= 0:
        build_jobs = max(1, min(args.jobs // 2, memory_gb() // BUILD_MEMORY_GB))
    build_limit = threading.Semaphore(build_jobs)

    def limited_build(build):
        with build_limit:
            return slots.call(compile_build, build, args, root)

    times = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs) + len(builds)) as pool:
        pending = {pool.submit(limited_build, build): ("build", build, None) for build in order}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, build, test = pending.pop(future)
                try:
                    verdict, detail, elapsed = future.result()
                except Exception as error:  # noqa: BLE001
                    verdict, detail, elapsed = "FAIL", f"runner error: {error}", 0.0
                note = f" ({detail})" if detail else ""
                times.append(f"{kind} {build.name if kind == 'build' else test.name} {elapsed:.1f}")
                if kind == "build":
                    build.status, build.detail, build.seconds = verdict, detail, elapsed
                    say(f"build {verdict:4} {build.name} {elapsed:.0f} s{note}")
                    if verdict == "PASS":
                        for each in build.tests:
                            future = pool.submit(slots.call, run_test, each, build, args)
                            pending[future] = ("test", build, each)
                    else:
                        failures.append(f"build {build.name} failed: {detail} "
                                        f"(log {args.build / build.name / 'build.log'})")
                        for each in build.tests:
                            results[each.name] = ("FAIL", "build failed", build)
                else:
                    results[test.name] = (verdict, detail, build)
                    label = verdict
                    if test.name in known:
                        label = "KNOWN" if verdict == "FAIL" else "FIXED"
                    say(f"test  {label:5} {test.name} {elapsed:.1f} s{note}")

    (args.build / "times.txt").write_text("\n".join(times) + "\n")

    # Sort the results
    known_failed = []
    for test in tests:
        verdict, detail, build = results[test.name]
        if verdict == "PASS":
            continue
        log = args.build / build.name / "runs" / test.name / "run.log"
        if test.name in known and build.status == "PASS":
            known_failed.append(test.name)
        else:
            failures.append(f"test {test.name} failed: {detail} (log {log})")

    # Merge per build, then across builds
    merged_files = []
    for build in order:
        data = [args.build / build.name / "runs" / test.name / "coverage.dat" for test in build.tests]
        data = [path for path in data if path.is_file()]
        if not data:
            continue
        merged = args.build / build.name / "merged.dat"
        status, _ = run_command(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
                                args.build, args.build / build.name / "merge.log", args.timeout)
        if status != 0 or not merged.is_file():
            failures.append(f"verilator_coverage could not merge {build.name}")
            continue
        merged_files.append(merged)
    if not merged_files:
        failures.append("no coverage data")
        return finish(failures, None, args, started)
    all_data = args.build / "merged.dat"
    status, _ = run_command(["verilator_coverage", "--write", str(all_data),
                             "--write-info", str(args.build / "coverage.info")]
                            + [str(path) for path in merged_files],
                            args.build, args.build / "merge.log", args.timeout)
    if status != 0:
        failures.append("verilator_coverage could not merge the builds")

    # Count lines and branches of the RTL
    try:
        points = collect(merged_files, root)
    except ValueError as error:
        failures.append(f"coverage data: {error}")
        return finish(failures, None, args, started)
    excluded_lines = apply_exclusions(points, exclusions)
    units = figures(points, excluded_lines)
    rtl_files = sorted(str(path.relative_to(root)) for path in (root / "rtl").rglob("*.sv")
                       if is_rtl(str(path.relative_to(root))))
    logic_re = re.compile(r"^\s*(always\w*|function|task)\b", re.M)
    unreached = [path for path in rtl_files
                 if path not in units and logic_re.search((root / path).read_text())]
    packages = [path for path in unreached if re.search(r"^\s*package\b", (root / path).read_text(), re.M)]
    unreached = [path for path in unreached if path not in packages]
    structural = [path for path in rtl_files if path not in units and path not in unreached + packages]

    report = []
    report.append("Coverage of the RTL (make coverage), Verilator line and branch points")
    report.append(f"{'file':40} {'lines':>17} {'branches':>17}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for path in sorted(units):
        unit = units[path]
        for index in (0, 1):
            total_lines[index] += unit["lines"][index]
            total_branches[index] += unit["branches"][index]
        report.append(f"{path:40} {unit['lines'][0]:5}/{unit['lines'][1]:5} {percent(unit['lines']):5.1f}% "
                      f"{unit['branches'][0]:5}/{unit['branches'][1]:5} {percent(unit['branches']):5.1f}%")
    report.append(f"{'total':40} {total_lines[0]:5}/{total_lines[1]:5} {percent(total_lines):5.1f}% "
                  f"{total_branches[0]:5}/{total_branches[1]:5} {percent(total_branches):5.1f}%")
    for path in structural:
        report.append(f"{path}: instances only, no line or branch points")
    for path in packages:
        report.append(f"{path}: package, not measured (Verilator puts no points in package functions)")
    for path in unreached:
        report.append(f"{path}: no instance in any build")
        failures.append(f"{path} has logic but no coverage points in any build")

    # Exclusions that apply
    report.append("")
    report.append(f"Exclusions ({len(exclusions)}, from {args.exclusions.name})")
    for exclusion in exclusions:
        report.append(f"  {exclusion.path}:{exclusion.span()} {exclusion.label()}: {exclusion.reason}")
        if exclusion.used == 0:
            failures.append(f"{exclusion.where}: excludes no point "
                            f"({exclusion.path}:{exclusion.span()} {exclusion.label()})")
        elif exclusion.reached:
            failures.append(f"{exclusion.where}: excludes {exclusion.reached} points that the tests reach "
                            f"({exclusion.path}:{exclusion.span()} {exclusion.label()})")

    # Cover points: properties in the RTL and the test plan's counts from the test logs
    report.append("")
    report.append("Cover points")
    missed_covers = []
    user_points = sorted((point for point in points.values() if point.kind == "user" and is_rtl(point.path)),
                         key=lambda point: (point.path, point.line))
    for point in user_points:
        report.append(f"  {point.path}:{point.line} {point.comment}: {point.count}")
        if point.count == 0:
            missed_covers.append(f"{point.path}:{point.line} {point.comment}")
    for test_name, pattern, description, where in cover_points:
        if test_name not in results:
            failures.append(f"{where}: test {test_name} is not in the coverage run")
            continue
        _, _, build = results[test_name]
        count = count_cover_point(args.build / build.name / "runs" / test_name / "run.log", pattern)
        if count is None and test_name in known_failed:
            # A known failure may stop before it prints the count, so the point counts as missed
            report.append(f"  {description} ({test_name}): not printed, the test is a known failure")
            missed_covers.append(f"{description} ({test_name})")
            continue
        if count is None:
            failures.append(f"{where}: no line of the {test_name} log matches its pattern")
            continue
        report.append(f"  {description} ({test_name}): {count}")
        if count == 0:
            missed_covers.append(f"{description} ({test_name})")

    # Compare with the target
    report.append("")
    measured = {
        "lines": (percent(total_lines) >= TARGET, f"lines {percent(total_lines):.1f}%"),
        "branches": (percent(total_branches) >= TARGET, f"branches {percent(total_branches):.1f}%"),
        "cover_points": (not missed_covers, f"{len(missed_covers)} of {len(user_points) + len(cover_points)} "
                                            "cover points not reached"),
    }
    waived = [name for name in known if name.startswith("coverage")]
    for figure, (met, text) in measured.items():
        if met:
            report.append(f"target {figure}: {text}, met")
            continue
        waiver = next((name for name in waived if name in ("coverage", "coverage_" + figure)), None)
        if waiver:
            report.append(f"target {figure}: {text}, missed, known issue: {known[waiver]}")
        else:
            report.append(f"target {figure}: {text}, missed")
            failures.append(f"coverage target missed: {text}")
    for name in waived:
        covered = [figure for figure in measured if name in ("coverage", "coverage_" + figure)]
        if covered and all(measured[figure][0] for figure in covered):
            report.append(f"known issue '{name}' is met now, take it off the list")
    for text in missed_covers:
        report.append(f"  not reached: {text}")

    # Missed lines and branches per file
    report.append("")
    report.append("Missed lines and branches (line:kind)")
    for path in sorted(units):
        unit = units[path]
        if unit["missed_lines"]:
            report.append(f"  {path} lines {ranges(unit['missed_lines'])}")
        if unit["missed_branches"]:
            report.append(f"  {path} branches {' '.join(unit['missed_branches'])}")

    # Tests
    report.append("")
    chosen_from = f"the set in {args.set.name}" if args.set is not None else "every test"
    report.append(f"Tests: {len(tests)} of {all_tests} in {len(builds)} builds ({chosen_from})")
    for test in tests:
        if test.name in known and results[test.name][0] == "PASS":
            report.append(f"  known issue passes under Verilator: {test.name}")
    for name in known_failed:
        _, _, build = results[name]
        kept = (args.build / build.name / "runs" / name / "coverage.dat").is_file()
        state = "coverage kept" if kept else "no coverage data"
        report.append(f"  known failure, {state}: {name}: {known[name]}")
    return finish(failures, report, args, started)


def finish(failures, report, args, started):
    minutes = (time.monotonic() - started) / 60.0
    lines = list(report or [])
    lines.append(f"Run time {minutes:.1f} min with {args.jobs} jobs")
    if failures:
        lines.append("")
        lines.append(f"coverage FAILED ({len(failures)}):")
        lines += [f"  {failure}" for failure in failures]
    (args.build / "summary.txt").write_text("\n".join(lines) + "\n")
    say("")
    say("\n".join(lines))
    say(f"coverage: summary in {args.build / 'summary.txt'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
