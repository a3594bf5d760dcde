#!/usr/bin/env python3
"""Regression runner."""

import argparse
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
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


def run_command(command, cwd, log_path, timeout):
    """Run a shell command into a log; return its status (None on a time-out), wall and CPU seconds."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=cwd,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        # Reap the shell with wait4, whose usage counts the simulator and compilers it waited for
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                break
            if time.monotonic() - start > timeout:
                # Kill the whole group, since the simulator may fork its compiler
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None, time.monotonic() - start, 0.0
            time.sleep(0.1)
    return process.returncode, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def model_key(test):
    return tuple(test.c_files) + tuple(f"l:{name}" for name in test.libraries)


class Model:
    """The C files of some tests, built once into a shared library for the simulator to load."""

    def __init__(self, c_files, libraries, folder):
        self.c_files = c_files
        self.libraries = libraries
        key = " ".join(list(c_files) + [f"-l{name}" for name in libraries])
        self.folder = folder / hashlib.sha1(key.encode()).hexdigest()[:12]
        self.library = self.folder / "model"
        self.done = False
        self.problem = ""


def build_model(model, args, root):
    # Start from an empty folder, so that a library of an earlier run is never loaded
    shutil.rmtree(model.folder, ignore_errors=True)
    model.folder.mkdir(parents=True)
    missing = [path for path in model.c_files if not (root / path).is_file()]
    if missing:
        model.problem = "missing " + ", ".join(missing)
        return "FAIL", model.problem, 0.0, 0.0
    # Link the system libraries that the tests name into the model itself
    sources = [shlex.quote(str(root / path)) for path in model.c_files]
    sources += [f"-l{shlex.quote(name)}" for name in model.libraries]
    command = args.model_build_cmd.format(
        sources=" ".join(sources),
        library=shlex.quote(str(model.library)),
    )
    log_path = model.folder / "build.log"
    status, elapsed, cpu = run_command(command, model.folder, log_path, args.timeout)
    if status is None:
        model.problem = f"C model build timeout after {args.timeout} s"
    elif status != 0:
        model.problem = f"C model build exit status {status} (log {log_path})"
    return ("FAIL" if model.problem else "PASS"), model.problem, elapsed, cpu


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
        return "FAIL", "missing " + ", ".join(missing), 0.0, 0.0
    libraries = [shared_library(name) for name in test.libraries]
    if None in libraries:
        absent = [name for name, path in zip(test.libraries, libraries) if path is None]
        log_path.write_text("missing library: " + ", ".join(absent) + "\n")
        return "FAIL", "missing library " + ", ".join(absent), 0.0, 0.0

    # Load the prebuilt C model where the runner has one, else hand the simulator the sources
    model = getattr(args, "models", {}).get(model_key(test))
    if model is not None and model.problem:
        log_path.write_text(f"C model not built: {model.problem}\n")
        return "FAIL", f"C model not built: {model.problem}", 0.0, 0.0
    if model is not None:
        c_text = args.model_load.format(library=shlex.quote(str(model.library)))
    else:
        c_text = " ".join([shlex.quote(str(root / path)) for path in test.c_files]
                          + [f"-sv_lib {shlex.quote(path)}" for path in libraries])

    fields = {
        "filelist": shlex.quote(str(root / test.filelist)),
        "top": shlex.quote(test.top),
        "seed": test.seed,
        "plusargs": " ".join(shlex.quote(arg) for arg in test.plusargs),
        "cfiles": c_text,
        "work": shlex.quote(str(work)),
    }
    command = args.sim_cmd.format(**fields)
    status, elapsed, cpu = run_command(command, work, log_path, args.timeout)
    if status is None:
        return "FAIL", f"timeout after {args.timeout} s", elapsed, cpu

    text = log_path.read_text(errors="replace")
    error_line = next(
        (line for line in text.splitlines()[1:] if args.error_re.search(line)), None
    )
    if status != 0:
        return "FAIL", f"exit status {status}", elapsed, cpu
    if error_line is not None:
        return "FAIL", "error: " + error_line.strip()[:120], elapsed, cpu
    if PASS_LINE not in text:
        return "FAIL", f"no '{PASS_LINE}' line", elapsed, cpu
    return "PASS", "", elapsed, cpu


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


def read_durations(path):
    durations = {}
    if path.is_file():
        for text in path.read_text().splitlines():
            words = text.split()
            if len(words) == 2:
                try:
                    durations[words[0]] = float(words[1])
                except ValueError:
                    pass
    return durations


class Slots:
    """Job slots shared with make's jobserver, so that targets run side by side stay within -j.

    Without a jobserver every slot is free and --jobs alone sets the limit. Under one, the
    first slot is the one make gave this process, and each further slot is a token of the
    jobserver, taken before a job starts and given back when it ends.
    """

    def __init__(self):
        self.read_fd = self.write_fd = None
        self.own_free = True
        self.lock = threading.Lock()
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-(?:auth|fds)=(\d+),(\d+)", flags)
        try:
            if fifo:
                self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR)
            elif pipe:
                read_fd, write_fd = int(pipe.group(1)), int(pipe.group(2))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except OSError:
            # make leaves the pipe closed to a command it does not run as a sub-make
            self.read_fd = self.write_fd = None

    def take(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.read_fd is None:
            return b""
        while True:
            try:
                return os.read(self.read_fd, 1)
            except InterruptedError:
                continue

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif token:
            os.write(self.write_fd, token)

    def call(self, function, *arguments):
        token = self.take()
        try:
            return function(*arguments)
        finally:
            self.give(token)


class Queue:
    """Tests in the order to start them, each once its C model is built."""

    def __init__(self, models, tests):
        self.models = list(models)
        self.tests = list(tests)
        self.ready = threading.Condition()

    def take(self, args):
        with self.ready:
            while True:
                if self.models:
                    return "model", self.models.pop(0)
                for index, test in enumerate(self.tests):
                    model = args.models.get(model_key(test))
                    if model is None or model.done:
                        return "test", self.tests.pop(index)
                if not self.tests:
                    return None, None
                self.ready.wait()

    def model_done(self, model):
        with self.ready:
            model.done = True
            self.ready.notify_all()


def main():
    parser = argparse.ArgumentParser(description="Run the tests of tests.txt")
    parser.add_argument("--sim-cmd", required=True,
                        help="simulator command with {filelist} {top} {seed} "
                             "{plusargs} {cfiles} {work}")
    parser.add_argument("--error-pattern", required=True,
                        help="regular expression of a simulator error line")
    parser.add_argument("--model-build-cmd", default="",
                        help="command that builds a test's C files {sources} into the shared "
                             "library {library}, once for every test with the same files")
    parser.add_argument("--model-load", default="",
                        help="simulator options that load the library {library}, in place "
                             "of the C files in {cfiles}")
    parser.add_argument("--tests", type=Path, default=Path("dv/tests/tests.txt"))
    parser.add_argument("--known", type=Path, default=Path("dv/tests/known_issues.txt"))
    parser.add_argument("--build", type=Path, default=Path("build/tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--only", default="", help="run only tests whose name matches")
    parser.add_argument("--first", default="",
                        help="start tests whose name matches first, where no earlier run "
                             "recorded their time")
    args = parser.parse_args()

    root = Path(os.environ.get("JY_ROOT", Path(__file__).resolve().parent.parent))
    args.error_re = re.compile(args.error_pattern)
    args.build = args.build.resolve()
    if bool(args.model_build_cmd) != bool(args.model_load):
        print("run_tests: --model-build-cmd and --model-load go together")
        print("0 passed, 1 failed")
        return 1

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
        # Refuse a selection that names no test, so a mistyped pattern never passes
        if not tests:
            print(f"run_tests: no test matches '{args.only}'")
            print("0 passed, 1 failed")
            return 1
    # Names with a colon, and coverage lines, list issues other than a failing test
    for name in sorted(set(known) - {test.name for test in tests}):
        if not args.only and ":" not in name and not name.startswith("coverage"):
            print(f"run_tests: known issue '{name}' names no test")

    # One C model build for each set of C files
    args.models = {}
    if args.model_build_cmd:
        for test in tests:
            if test.c_files and model_key(test) not in args.models:
                args.models[model_key(test)] = Model(test.c_files, test.libraries,
                                                     args.build / ".models")

    # Start the longest tests first: by their time in the last run here, else those named by
    # --first, then those with the C model (the top-level tests) ahead of the unit tests
    durations_path = args.build / ".durations"
    durations = read_durations(durations_path)

    def expected(test):
        if test.name in durations:
            return durations[test.name]
        if args.first and re.search(args.first, test.name):
            return 1e7
        return 1e6 if test.c_files else 1e5

    order = sorted(tests, key=lambda test: -expected(test))

    print(f"run_tests: {len(tests)} tests, {len(args.models)} C model builds, {args.jobs} jobs, "
          f"{args.timeout} s limit, logs in {args.build}")
    sys.stdout.flush()

    # Run in parallel and report each result as it ends
    results = {}
    queue = Queue(args.models.values(), order)
    print_lock = threading.Lock()
    totals = {"wall": 0.0, "cpu": 0.0}

    def report(kind, item, outcome):
        verdict, detail, elapsed, cpu = outcome
        note = f" ({detail})" if detail else ""
        with print_lock:
            totals["wall"] += elapsed
            totals["cpu"] += cpu
            if kind == "model":
                print(f"model {verdict:5} {' '.join(Path(path).name for path in item.c_files)} "
                      f"{elapsed:.1f} s, {cpu:.1f} s CPU{note}")
            else:
                results[item.name] = (verdict, detail)
                if elapsed > 0:
                    durations[item.name] = elapsed
                label = verdict
                if item.name in known:
                    label = "KNOWN" if verdict == "FAIL" else "FIXED"
                print(f"[{len(results)}/{len(tests)}] {label:5} {item.name} {elapsed:.1f} s, "
                      f"{cpu:.1f} s CPU{note}")
                for figure in target_figures(args.build / item.name / "run.log"):
                    print(f"    {item.name}: {figure}")
            sys.stdout.flush()

    slots = Slots()

    def worker():
        while True:
            kind, item = queue.take(args)
            if kind is None:
                return
            token = slots.take()
            try:
                if kind == "model":
                    outcome = build_model(item, args, root)
                else:
                    outcome = run_test(item, args, root)
            except Exception as error:  # noqa: BLE001
                outcome = "FAIL", f"runner error: {error}", 0.0, 0.0
                if kind == "model":
                    item.problem = outcome[1]
            finally:
                slots.give(token)
            report(kind, item, outcome)
            if kind == "model":
                queue.model_done(item)

    started = time.monotonic()
    workers = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    durations_path.parent.mkdir(parents=True, exist_ok=True)
    durations_path.write_text("".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(durations.items())))
    print(f"run_tests: done in {time.monotonic() - started:.0f} s, {totals['wall']:.0f} s of runs "
          f"and builds, {totals['cpu']:.0f} s CPU")

    # A test that never reported is a failure
    for test in tests:
        results.setdefault(test.name, ("FAIL", "no result"))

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
