#!/usr/bin/env python3
"""Build and run the tests of dv/tests.list in parallel."""
import argparse
import concurrent.futures
import dataclasses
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

ROOT = Path(__file__).resolve().parent.parent
BUILD_TIMEOUT = 1200
BUILD_JOBS = 2
TAIL_LINES = 20
TIMEOUT_STATUS = 124

# Verilator options of every testbench that the runner builds itself. Their tests run for
# seconds, so the C++ is compiled at -O1, which builds in half the time of -O2 and runs
# about as fast.
VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-O3",
    "--x-assign", "fast",
    "--x-initial", "unique",
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-expr", "--coverage-user", "dv/coverage.vlt"]

# Every test runs in its own build folder and leaves its coverage data there. The run
# scripts that change to the repository root pass the plusarg on to their simulation. A
# script that runs several simulations gives each its own file matching COVERAGE_FILES,
# and make coverage merges them all.
COVERAGE_FILE = "coverage.dat"
COVERAGE_FILES = "coverage*.dat"

PASS_LINE = re.compile(r"^\s*PASS\b")
FAIL_LINE = re.compile(r"^\s*FAIL\b")
ERROR_LINE = re.compile(r"^(\[[^\]]*\]\s*)?%Error")
BUILD_ERROR = re.compile(r"%Error: Exiting due to|make(\[\d+\])?: \*\*\*.*Error|\bbuild failed\b",
                         re.IGNORECASE)


@dataclasses.dataclass
class Test:
    name: str
    kind: str
    target: list
    args: list
    timeout: int


@dataclasses.dataclass
class Result:
    name: str
    status: str
    reason: str = ""
    seconds: float = 0.0
    log: Path = None
    cpu: float = 0.0


def cores():
    if "LB_JOBS" in os.environ:
        return max(1, int(os.environ["LB_JOBS"]))
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return max(1, os.cpu_count() or 1)


def parse_list(path):
    """One test a line: name, recipe, plusargs (or -), timeout in seconds."""
    tests = []
    names = set()
    for number, raw in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = shlex.split(line)
        if len(fields) < 3 or not fields[-1].isdigit():
            raise ValueError(f"{path}:{number}: expected name, recipe, plusargs and timeout")
        name, recipe, timeout = fields[0], fields[1], int(fields[-1])
        args = [arg for arg in fields[2:-1] if arg != "-"]
        kind, _, rest = recipe.partition(":")
        if kind not in ("run", "vlt", "py") or not rest:
            raise ValueError(f"{path}:{number}: unknown recipe {recipe}")
        if name in names:
            raise ValueError(f"{path}:{number}: test {name} listed twice")
        names.add(name)
        tests.append(Test(name, kind, rest.split(":"), args, timeout))
    return tests


def run_command(command, cwd, env, timeout, log):
    """Run in a process group of its own, kill the group on a time-out. Gives the exit code,
    whether it timed out, and the wall-clock and CPU seconds (user and system, of the
    command and every process that it waited for)."""
    start = time.monotonic()
    with open(log, "w", encoding="utf-8", errors="replace") as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdin=subprocess.DEVNULL,
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        status, usage = reap(process.pid, start + timeout)
        timed_out = status is None
        for sig in (signal.SIGTERM, signal.SIGKILL) if timed_out else ():
            try:
                os.killpg(process.pid, sig)
            except ProcessLookupError:
                pass
            status, usage = reap(process.pid, time.monotonic() + 5)
            if status is not None:
                break
        if status is None:
            _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, timed_out, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def reap(pid, deadline):
    """Exit status and resource use of a child, or None once the deadline has passed."""
    delay = 0.001
    while True:
        done, status, usage = os.wait4(pid, os.WNOHANG)
        if done:
            return status, usage
        if time.monotonic() > deadline:
            return None, None
        time.sleep(delay)
        delay = min(delay * 2, 0.05)


def strip_comments(path):
    lines = path.read_text(encoding="utf-8").splitlines()
    return "\n".join(line.split("//", 1)[0] for line in lines)


def read_filelist(path, root, seen=None):
    """Source files of a Verilator file list, nested -f lists included."""
    seen = seen if seen is not None else set()
    files = []
    iterator = iter(strip_comments(path).split())
    for token in iterator:
        if token in ("-f", "-F"):
            nested = root / next(iterator)
            if nested not in seen:
                seen.add(nested)
                files.extend(read_filelist(nested, root, seen))
        elif not token.startswith(("-", "+")):
            files.append(root / token)
    return files


class Runner:
    def __init__(self, root, build, jobs, python=None, cache=None, coverage=True):
        self.root = Path(root).resolve()
        self.coverage = coverage
        self.build = Path(build).resolve()
        self.cache = Path(cache) if cache else self.build.parent / "ccache"
        self.jobs = jobs
        self.python = python
        self.build_locks = {}
        self.build_results = {}
        self.lock = threading.Lock()
        self.wait_for = {}
        self.announce = {}

    def environment(self, test_build):
        env = dict(os.environ)
        env["LB_ROOT"] = str(self.root)
        env["LB_BUILD_DIR"] = str(test_build)
        env["LB_JOBS"] = str(BUILD_JOBS)
        if not self.coverage:
            env["LB_NO_COVERAGE"] = "1"
        if self.python:
            env["PYTHON"] = str(self.python)
        if shutil.which("ccache") and "OBJCACHE" not in env:
            env["OBJCACHE"] = "ccache"
            env.setdefault("CCACHE_DIR", str(self.cache))
            env.setdefault("CCACHE_BASEDIR", str(self.root))
            env.setdefault("CCACHE_NOHASHDIR", "1")
        return env

    def verilator_build(self, test):
        """Build a Verilator top once, however many tests share it. The CPU seconds of the
        build go to the test that made it."""
        top, lists = test.target[0], test.target[1:]
        flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if self.coverage else [])
        label = " ".join(test.target) + ("" if self.coverage else " no-coverage")
        key = hashlib.sha1(label.encode()).hexdigest()[:8]
        with self.lock:
            build_lock = self.build_locks.setdefault(key, threading.Lock())
        with build_lock:
            if key in self.build_results:
                return (*self.build_results[key], 0.0)
            out = self.build / f"{top}-{key}"
            out.mkdir(parents=True, exist_ok=True)
            missing = []
            cpu = 0.0
            command = ["verilator", *flags, "-j", str(BUILD_JOBS),
                       "--top-module", top, "-Mdir", str(out / "obj"), "-o", top]
            for name in lists:
                path = self.root / name
                if not path.is_file():
                    missing.append(name)
                    continue
                missing.extend(str(p.relative_to(self.root)) for p in read_filelist(path, self.root)
                               if not p.is_file())
                command += ["-f", name]
            if missing:
                result = (None, "missing " + " ".join(missing))
            elif not shutil.which("verilator"):
                result = (None, "verilator not found")
            else:
                log = out / "build.log"
                code, timed_out, _, cpu = run_command(command, self.root,
                                                      self.environment(out), BUILD_TIMEOUT, log)
                if timed_out:
                    result = (None, f"build timed out, see {log}")
                elif code != 0:
                    result = (None, f"build failed, see {log}")
                else:
                    result = (out / "obj" / top, "")
            self.build_results[key] = result
            return (*result, cpu)

    def command(self, test, test_build):
        """Command of a test, or None and the reason, and the CPU seconds of its build."""
        if test.kind == "run":
            script = self.root / test.target[0]
            if not script.is_file():
                return None, f"missing {test.target[0]}", 0.0
            return ["bash", str(script), *test.args, *self.coverage_args(test_build)], "", 0.0
        if test.kind == "py":
            script = self.root / test.target[0]
            if not script.is_file():
                return None, f"missing {test.target[0]}", 0.0
            if not self.python or not Path(self.python).is_file():
                return None, f"python with the project packages not found ({self.python})", 0.0
            return [str(self.python), str(script), *test.args], "", 0.0
        binary, reason, cpu = self.verilator_build(test)
        if binary is None:
            return None, reason, cpu
        return [str(binary), *test.args, *self.coverage_args(test_build)], "", cpu

    def coverage_args(self, test_build):
        return [coverage_arg(test_build)] if self.coverage else []

    def run(self, test):
        try:
            return self.run_one(test)
        except Exception as error:  # a broken list or recipe fails its test, not the run
            return Result(test.name, "FAIL", f"runner error: {error}", 0.0, None)

    def run_one(self, test):
        test_build = self.build / test.name
        test_build.mkdir(parents=True, exist_ok=True)
        for stale in test_build.glob(COVERAGE_FILES):
            stale.unlink()
        log = test_build / "run.log"
        if test.name in self.wait_for:
            self.wait_for[test.name].wait()
        try:
            command, reason, build_cpu = self.command(test, test_build)
            if command is None:
                log.write_text(reason + "\n", encoding="utf-8")
                return Result(test.name, "FAIL", reason, 0.0, log, build_cpu)
            cwd = self.root if test.kind == "py" else test_build
            code, timed_out, seconds, cpu = run_command(command, cwd,
                                                        self.environment(test_build),
                                                        test.timeout, log)
            result = judge(test, code, timed_out, seconds, log)
            result.cpu = build_cpu + cpu
            return result
        finally:
            if test.name in self.announce:
                self.announce[test.name].set()

    def run_all(self, tests, report):
        # Tests that share a run script wait until the first of them has built,
        # unless the script locks its own build with flock.
        scripts = {}
        for test in tests:
            if test.kind == "run":
                scripts.setdefault(test.target[0], []).append(test)
        first = []
        for script, group in scripts.items():
            path = self.root / script
            locks = path.is_file() and "flock" in path.read_text(encoding="utf-8", errors="replace")
            if len(group) > 1 and not locks:
                event = threading.Event()
                self.announce[group[0].name] = event
                for follower in group[1:]:
                    self.wait_for[follower.name] = event
                first.append(group[0])

        # The longest test of each shared script first, so that those testbenches start
        # their builds at once, then the longest time-out first
        rest = sorted((test for test in tests if test not in first), key=lambda test: -test.timeout)
        shared = {script for script, group in scripts.items() if len(group) > 1}
        leaders = []
        for script in sorted(shared):
            leaders.append(next(test for test in rest if test.kind == "run"
                                and test.target[0] == script))
        leaders.sort(key=lambda test: -test.timeout)
        rest = leaders + [test for test in rest if test not in leaders]

        # One test per core. A build runs BUILD_JOBS compilers, which the tests that wait
        # for it leave idle.
        results = {}
        workers = max(1, self.jobs)
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            futures = [pool.submit(self.run, test) for test in first + rest]
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                results[result.name] = result
                report(result)
        return [results[test.name] for test in tests]


def coverage_arg(test_build):
    return f"+verilator+coverage+file+{test_build / COVERAGE_FILE}"


def judge(test, code, timed_out, seconds, log):
    text = log.read_text(encoding="utf-8", errors="replace")
    lines = text.splitlines()
    if timed_out:
        return Result(test.name, "TIMEOUT", f"timed out after {test.timeout} s", seconds, log)
    if code is not None and code < 0:
        return Result(test.name, "FAIL", f"crashed with signal {-code}", seconds, log)
    if code == TIMEOUT_STATUS:
        return Result(test.name, "TIMEOUT", "a timeout inside the test expired", seconds, log)
    if code == 0 and test.kind == "py":
        return Result(test.name, "PASS", "", seconds, log)
    if code != 0:
        reason = f"exit code {code}"
    elif any(FAIL_LINE.match(line) or ERROR_LINE.match(line) for line in lines):
        reason = "FAIL or %Error line"
    elif not any(PASS_LINE.match(line) for line in lines):
        reason = "no PASS line"
    else:
        return Result(test.name, "PASS", "", seconds, log)
    if BUILD_ERROR.search(text):
        return Result(test.name, "NOBUILD", "build error", seconds, log)
    return Result(test.name, "FAIL", reason, seconds, log)


def default_python(root):
    if os.environ.get("PYTHON"):
        return Path(os.environ["PYTHON"])
    return root / "build" / "venv" / "bin" / "python"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="tests to run, all by default")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--list", type=Path, help="test list, dv/tests.list by default")
    parser.add_argument("--build", type=Path, help="build folder, build/tests by default")
    parser.add_argument("--jobs", type=int, default=cores())
    args = parser.parse_args()

    root = args.root.resolve()
    tests = parse_list(args.list or root / "dv" / "tests.list")
    if args.names:
        known = {test.name for test in tests}
        unknown = [name for name in args.names if name not in known]
        if unknown:
            print(f"unknown test {' '.join(unknown)}")
            print(f"0 passed, {len(unknown)} failed")
            return 1
        tests = [test for test in tests if test.name in args.names]

    runner = Runner(root, args.build or root / "build" / "tests", args.jobs,
                    default_python(root))

    def report(result):
        shown = result.log.relative_to(root) if result.log and result.log.is_relative_to(root) \
            else result.log
        times = f"{result.seconds:7.1f} s {result.cpu:7.1f} s CPU"
        if result.status == "PASS":
            print(f"PASS     {result.name:<16} {times}", flush=True)
            return
        print(f"{result.status:<8} {result.name:<16} {times}  {result.reason} ({shown})",
              flush=True)
        if result.log and result.log.is_file():
            tail = result.log.read_text(encoding="utf-8", errors="replace").splitlines()
            for line in tail[-TAIL_LINES:]:
                print(f"    | {line}")

    results = runner.run_all(tests, report)
    known = known_issues(root, "test")
    passed = sum(result.status == "PASS" for result in results)
    listed = [result.name for result in results if result.status != "PASS" and result.name in known]
    failed = len(results) - passed - len(listed)
    for name in listed:
        print(f"known issue, not counted: {name} ({known[name]})")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


def known_issues(root, kind):
    """Entries of dv/known_issues.list of one kind, each name with its reason."""
    entries = {}
    path = root / "dv" / "known_issues.list"
    if not path.is_file():
        return entries
    for line in path.read_text(encoding="utf-8").splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            raise ValueError(f"{path}: an entry needs a kind, a name and a reason: {line}")
        if fields[0] == kind:
            entries[fields[1]] = fields[2]
    return entries


if __name__ == "__main__":
    sys.exit(main())
