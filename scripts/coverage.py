#!/usr/bin/env python3
"""Build the listed tests in Verilator with coverage, run them, merge their data and judge the figures."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import coverage_report  # noqa: E402
import run_tests  # noqa: E402

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"


class Tokens:
    """Cores shared by the builds and the runs; a waiting build goes first,
    and among the runs the one of the highest rank."""

    def __init__(self, count):
        self.free = count
        self.total = count
        self.builds_waiting = 0
        self.ranks = []
        self.condition = threading.Condition()

    def take(self, count, build=False, rank=0.0):
        with self.condition:
            if build:
                self.builds_waiting += 1
                self.condition.wait_for(lambda: self.free >= min(count, self.total))
                self.builds_waiting -= 1
            else:
                self.ranks.append(rank)
                self.condition.wait_for(lambda: self.free >= min(count, self.total)
                                        and self.builds_waiting == 0 and rank >= max(self.ranks))
                self.ranks.remove(rank)
                self.condition.notify_all()
            count = min(count, self.total)
            self.free -= count
        return count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()

    def grow(self, count):
        with self.condition:
            if count > self.total:
                self.free += count - self.total
                self.total = count
                self.condition.notify_all()


def follow_spare(tokens, path, base, done):
    """Take the runner's idle job slots, one of which is our own, once its
    other jobs have all started."""
    while not done.wait(2.0):
        try:
            spare = int(path.read_text().split()[0])
        except (OSError, IndexError, ValueError):
            continue
        if spare + 1 > tokens.total:
            say(f"coverage: the runner has {spare} idle job slots, so {spare + 1} cores from now")
        tokens.grow(max(base, spare + 1))


running = set()
running_lock = threading.Lock()
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def kill_tree(pid):
    """Kill a process and everything it started.

    The children stay in our process group, so that the test runner's kill
    of a check that runs out of time reaches the compilers and simulators
    too; a time-out of our own therefore walks the tree instead."""
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
            children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
        except (OSError, IndexError, ValueError):
            continue
    pending = [pid]
    while pending:
        current = pending.pop()
        pending += children.get(current, [])
        try:
            os.kill(current, signal.SIGKILL)
        except OSError:
            pass


cpu_lock = threading.Lock()
cpu_seconds = {"build": 0.0, "run": 0.0}


def run_logged(command, log, timeout, cwd, kind=None):
    """Run a command with its output in a log; return the exit code, or None
    after a time-out, and the processor seconds of it and its children."""
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log, "wb") as out:
        out.write(("# " + " ".join(command) + "\n").encode())
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL)
        with running_lock:
            running.add(process)
        try:
            while True:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    process.returncode = os.waitstatus_to_exitcode(status)
                    break
                if timeout and time.monotonic() - start > timeout:
                    kill_tree(process.pid)
                    _, status, usage = os.wait4(process.pid, 0)
                    process.returncode = None
                    break
                time.sleep(0.2)
        finally:
            with running_lock:
                running.discard(process)
    seconds = usage.ru_utime + usage.ru_stime
    if kind:
        with cpu_lock:
            cpu_seconds[kind] += seconds
    return process.returncode, seconds


# File lists

def list_words(root, file_list):
    """Words of a file list with nested lists expanded, paths from the root."""
    path = root / file_list
    words = []
    tokens = path.read_text().split()
    index = 0
    while index < len(tokens):
        word = tokens[index]
        if word.startswith("//") or word.startswith("#"):
            index += 1
            continue
        if word in ("-f", "-F") and index + 1 < len(tokens):
            nested = tokens[index + 1]
            if word == "-F":
                nested = str((path.parent / nested).relative_to(root))
            words.append(("list", nested))
            words += list_words(root, nested)
            words.append(("end", nested))
            index += 2
            continue
        words.append(("word", word))
        index += 1
    return words


def uses_list(root, file_list, wanted):
    return any(kind == "list" and name == wanted for kind, name in list_words(root, file_list))


def library_file_list(root, file_list, library, wrapper, out):
    """The test's file list with the library's sources replaced by its wrapper.

    The packages and include folders of the library stay, because the
    testbench and the rest of the design import them."""
    lines = []
    depth = 0
    for kind, value in list_words(root, file_list):
        if kind == "list":
            if value == library.files:
                depth += 1
            continue
        if kind == "end":
            if value == library.files:
                depth -= 1
                if depth == 0:
                    lines.append(str(wrapper))
            continue
        if depth and not (value.startswith("+") or value.endswith("_pkg.sv")):
            continue
        lines.append(value)
    out.write_text("\n".join(lines) + "\n")


class Library:
    """A module built once as a Verilator library and shared by every instance."""

    def __init__(self, text):
        self.top, _, lists = text.partition("=")
        names = [name for name in lists.split(",") if name]
        if not self.top or not names:
            raise ValueError(f"--library {text!r} is not MODULE=LIST[,LIST]")
        self.extra, self.files = names[:-1], names[-1]


# Builds

def build_name(test):
    name = test["top"] + "".join("-" + define.lower() for define in test["defines"])
    digest = hashlib.sha1(test["files"].encode()).hexdigest()[:6]
    return f"{name}-{digest}"


def source_digest(root, command, folders=("rtl", "dv")):
    digest = hashlib.sha1(" ".join(command).encode())
    for folder in folders:
        for path in sorted((root / folder).rglob("*")):
            if path.suffix in (".sv", ".svh", ".v", ".f", ".vlt") and path.is_file():
                digest.update(str(path.relative_to(root)).encode())
                digest.update(path.read_bytes())
    return digest.hexdigest()


class Build:
    def __init__(self, name, test, folder, library_of=None):
        self.name = name
        self.files = test["files"]
        self.top = test["top"]
        self.defines = list(test["defines"])
        self.folder = folder
        self.library_of = library_of
        self.binary = folder / "obj" / (f"lib{library_of.top}.a" if library_of else "sim")
        self.log = folder / "build.log"
        self.ok = None
        self.reason = ""
        self.seconds = 0.0
        self.done = threading.Event()
        self.verilated = threading.Event()
        self.digest = None
        self.library = None

    def common(self, settings, jobs):
        build = [] if self.library_of or self.library else ["--build", "-j", str(jobs)]
        return (build + ["--assert", "--coverage-line", "--coverage-user",
                 "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
                + settings.verilator_flags
                + (["-MAKEFLAGS", settings.make_flags] if settings.make_flags else [])
                + ["--Mdir", str(self.folder / "obj")]
                + ["-D" + define for define in self.defines])

    def command(self, settings, jobs):
        if self.library_of:
            # the defines of the test's file list reach the library too
            library = self.library_of
            defines = [value.replace("+define+", "-D", 1) for kind, value in list_words(settings.root, self.files)
                       if kind == "word" and value.startswith("+define+")]
            return (["verilator", "--cc", "--lib-create", library.top, "--no-timing"] + self.common(settings, jobs)
                    + defines + ["--top-module", library.top]
                    + sum((["-f", name] for name in library.extra), []) + ["-f", library.files])
        files = ["-f", self.files]
        if self.library:
            library_folder = (self.library.folder / "obj").resolve()
            file_list = self.folder / "files.f"
            self.folder.mkdir(parents=True, exist_ok=True)
            library_file_list(settings.root, self.files, settings.library,
                              library_folder / f"{settings.library.top}.sv", file_list)
            files = ["-f", str(file_list), str(library_folder / f"lib{settings.library.top}.a")]
        return (["verilator", "--cc", "--exe", "--main", "--timing"] + self.common(settings, jobs)
                + ["-o", "sim", "--top-module", self.top] + files)


def compile_library(build, settings, jobs):
    """Compile a verilated library after one change to its wrapper.

    The wrapper's final block deletes the library's model, whose counters
    the coverage data is written from after every final block has run, so
    the write would read freed memory. The delete is dropped: the model
    lives until the simulation exits."""
    top = build.library_of.top
    wrapper = build.folder / "obj" / f"{top}.cpp"
    text = wrapper.read_text()
    if text.count("delete handlep__V;") != 1:
        with open(build.log, "a") as log:
            log.write(f"coverage: {wrapper} does not delete its model once, so it cannot be kept\n")
        return 1, 0.0
    wrapper.write_text(text.replace("delete handlep__V;", "// kept for the coverage write"))
    return compile_objects(build, settings, jobs, top)


def compile_objects(build, settings, jobs, top):
    """Compile the verilated objects of a build with Verilator's makefile."""
    return run_logged(["make", "-C", str(build.folder / "obj"), "-f", f"V{top}.mk", "-j", str(jobs)]
                      + settings.make_flags.split(), build.folder / "make.log", settings.build_timeout,
                      settings.root, "build")


def judge_build(build, settings, code, cpu, stamp, digest):
    """Verdict of a finished build; a good one stamps its digest."""
    build.reason = f"{cpu:.0f} s of processor time"
    if code is None:
        build.ok, build.reason = False, f"build passed its limit of {settings.build_timeout} s"
    elif code != 0 or not build.binary.exists():
        build.ok, build.reason = False, f"build exit code {code}, {build.reason}"
    else:
        build.ok = True
        stamp.write_text(digest)


def report_build(build, start):
    """Print a build's line and release the runs that wait for it."""
    build.seconds = time.monotonic() - start
    word = "BUILT " if build.ok else "FAIL  "
    text = f"{word} {'build ' + build.name:<48} {build.seconds:7.1f} s"
    if build.reason:
        text += f"  {build.reason}"
    if not build.ok:
        text += f"  [{build.log}]"
    say(text)
    build.verilated.set()
    build.done.set()


def do_build(build, settings, tokens):
    if build.library:
        do_build_on_library(build, settings, tokens)
        return
    jobs = tokens.take(settings.build_jobs, build=True)
    start = time.monotonic()
    try:
        command = build.command(settings, jobs)
        stamp = build.folder / "stamp"
        digest = source_digest(settings.root, [word for word in command if word not in ("-j", str(jobs))],
                               ("rtl",) if build.library_of else ("rtl", "dv"))
        build.digest = digest
        if build.binary.exists() and stamp.exists() and stamp.read_text() == digest:
            build.ok = True
            build.reason = "up to date"
            return
        stamp.unlink(missing_ok=True)
        code, cpu = run_logged(command, build.log, settings.build_timeout, settings.root, "build")
        if code == 0 and build.library_of:
            build.verilated.set()
            code, more = compile_library(build, settings, jobs)
            cpu += more
        judge_build(build, settings, code, cpu, stamp, digest)
    finally:
        tokens.give(jobs)
        report_build(build, start)


def do_build_on_library(build, settings, tokens):
    """Verilate a testbench while its library compiles, then compile it.

    The verilation runs on one thread and takes no token, because the
    library's compile holds them all until it ends."""
    library = build.library
    library.verilated.wait()
    start = time.monotonic()
    jobs = 0
    try:
        if library.digest is None or library.ok is False:
            library.done.wait()
            build.ok, build.reason = False, f"library {library.name} failed"
            return
        command = build.command(settings, 0)
        stamp = build.folder / "stamp"
        digest = source_digest(settings.root, command) + library.digest
        if build.binary.exists() and stamp.exists() and stamp.read_text() == digest:
            library.done.wait()
            build.ok = bool(library.ok)
            build.reason = "up to date" if build.ok else f"library {library.name} failed"
            return
        stamp.unlink(missing_ok=True)
        code, cpu = run_logged(command, build.log, settings.build_timeout, settings.root, "build")
        library.done.wait()
        if code == 0 and not library.ok:
            build.ok, build.reason = False, f"library {library.name} failed"
            return
        if code == 0:
            jobs = tokens.take(settings.build_jobs, build=True)
            code, more = compile_objects(build, settings, jobs, build.top)
            cpu += more
        judge_build(build, settings, code, cpu, stamp, digest)
    finally:
        if jobs:
            tokens.give(jobs)
        report_build(build, start)


# Runs

class Run:
    def __init__(self, test, build, folder):
        self.test = test
        self.name = test["name"]
        self.build = build
        self.log = folder / "test" / f"{self.name}.log"
        self.data = folder / "data" / f"{self.name}.dat"
        self.status = None
        self.reason = ""
        self.seconds = 0.0
        self.cpu = 0.0
        self.rank = 0.0


def judge_log(path, error_re):
    passed = False
    first_error = None
    with open(path, errors="replace") as log:
        next(log, None)
        for line in log:
            text = line.strip()
            if first_error is None and (error_re.search(line) or text.startswith(FAIL_LINE)):
                first_error = text
            if text == PASS_LINE:
                passed = True
    return passed, first_error


def do_run(run, settings, tokens):
    run.build.done.wait()
    if not run.build.ok:
        run.status, run.reason = "failed", f"build {run.build.name} failed"
        report_run(run, settings)
        return run
    tokens.take(1, rank=run.rank)
    start = time.monotonic()
    try:
        run.data.parent.mkdir(parents=True, exist_ok=True)
        run.data.unlink(missing_ok=True)
        seed = run.test["seed"]
        # A run ends at its 20th error, as in make test
        command = [str(run.build.binary.resolve()), f"+verilator+seed+{seed}", "+verilator+error+limit+20"]
        if run.test["random_init"]:
            command.append("+verilator+rand+reset+2")
        command += run.test["plusargs"] + [f"+verilator+coverage+file+{run.data.resolve()}"]
        # The list's limits are set for the simulator, so a run here gets
        # the larger of its own limit and the list's
        timeout = max(run.test["timeout"] or 0, settings.timeout)
        code, run.cpu = run_logged(command, run.log, timeout, settings.root, "run")
    finally:
        run.seconds = time.monotonic() - start
        tokens.give(1)
    if code is None:
        run.status, run.reason = "failed", f"wall-clock limit of {timeout} s reached"
    else:
        passed, first_error = judge_log(run.log, settings.error_re)
        if code != 0:
            run.status, run.reason = "failed", f"exit code {code}" + (f": {first_error[:140]}" if first_error else "")
        elif first_error:
            run.status, run.reason = "failed", f"error line: {first_error[:140]}"
        elif not passed:
            run.status, run.reason = "failed", f"no '{PASS_LINE}' line"
        else:
            run.status = "passed"
    if run.status == "passed" and not run.data.exists():
        run.status, run.reason = "failed", "no coverage data written"
    if run.status == "failed" and run.name in settings.known:
        run.status = "known"
        run.reason = f"{settings.known[run.name]} ({run.reason})"
    report_run(run, settings)
    return run


def report_run(run, settings):
    word = {"passed": "PASS", "failed": "FAIL", "known": "KNOWN"}[run.status]
    text = f"{word:<6} {run.name:<48} {run.seconds:7.1f} s  {run.cpu:7.1f} s cpu"
    if run.reason:
        text += f"  {run.reason}"
    if run.status != "passed" and run.log.exists():
        text += f"  [{run.log}]"
    say(text)


def select_tests(settings):
    tests, problems = run_tests.read_test_list(settings.root / settings.test_list)
    picked = []
    for pattern in [word.strip() for word in settings.tests.split(",") if word.strip()]:
        hits = [test for test in tests if fnmatch.fnmatchcase(test["name"], pattern)]
        if not hits:
            problems.append((settings.test_list, f"no test is named {pattern}"))
        picked += [test for test in hits if test not in picked]
    return picked, problems


def stop(number, frame):
    with running_lock:
        for process in running:
            kill_tree(process.pid)
    sys.exit(128 + number)


def main():
    signal.signal(signal.SIGTERM, stop)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", dest="test_list", default="dv/tests.list")
    parser.add_argument("--tests", required=True, help="comma-separated names or patterns of the tests to run")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=4, help="compiler jobs of one build")
    parser.add_argument("--timeout", type=int, default=900, help="seconds a test")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds a build")
    parser.add_argument("--verilator-flags", default="", help="further Verilator options")
    parser.add_argument("--make-flags", default="", help="variables for the make of each build")
    parser.add_argument("--library", default="",
                        help="MODULE=LIST[,LIST]: build the module once as a library for every test whose "
                             "file list includes the last LIST")
    parser.add_argument("--error-pattern", default=r"^%(Error|Fatal)|^(ERROR|FATAL)\b|: error:")
    parser.add_argument("--min", type=float, default=90.0, help="least percentage of lines and branches")
    parser.add_argument("--report-only", action="store_true", help="judge the merged data of the last run")
    parser.add_argument("--require-cover", action="append", default=[],
                        help="pattern of RTL cover properties (instance.label) of which one must be hit")
    settings = parser.parse_args()

    settings.root = Path.cwd()
    settings.build = Path(settings.build)
    settings.verilator_flags = settings.verilator_flags.split()
    settings.library = Library(settings.library) if settings.library else None
    settings.known = run_tests.read_known_failures(settings.root / settings.known)
    settings.error_re = re.compile(settings.error_pattern)
    merged = settings.build / "merged.dat"
    start = time.monotonic()
    status = 0

    if not settings.report_only:
        tests, problems = select_tests(settings)
        for where, problem in problems:
            say(f"FAIL   {where}: {problem}")
        if problems or not tests:
            say("coverage failed: the test selection does not read")
            return 1

        # data of earlier runs must not count
        for old in (settings.build / "data").glob("*.dat"):
            old.unlink()
        builds = {}
        runs = []
        for test in tests:
            name = build_name(test)
            if name not in builds:
                builds[name] = Build(name, test, settings.build / "builds" / name)
                if settings.library and uses_list(settings.root, test["files"], settings.library.files):
                    library_name = settings.library.top + "-" + name
                    if library_name not in builds:
                        builds[library_name] = Build(library_name, test, settings.build / "builds" / library_name,
                                                     settings.library)
                    builds[name].library = builds[library_name]
            runs.append(Run(test, builds[name], settings.build))

        # Runs start longest first by the times of the last run, or else in
        # the order of the selection.
        history_path = settings.build / "durations.json"
        try:
            history = json.loads(history_path.read_text())
        except (OSError, ValueError):
            history = {}
        for position, run in enumerate(runs):
            run.rank = history.get(run.name, -position / len(runs))

        # The builds take several cores each and go first, the largest
        # first; each run waits for its own build.
        tokens = Tokens(max(1, settings.jobs))
        spare_done = threading.Event()
        if os.environ.get("SPARE_JOBS_FILE"):
            threading.Thread(target=follow_spare, daemon=True,
                             args=(tokens, Path(os.environ["SPARE_JOBS_FILE"]), max(1, settings.jobs),
                                   spare_done)).start()
        order = sorted(builds.values(), key=lambda build: (not build.library_of,
                                                           -sum(run.build is build for run in runs)))
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(order) + len(runs)) as pool:
            try:
                for build in order:
                    pool.submit(do_build, build, settings, tokens)
                results = list(pool.map(lambda run: do_run(run, settings, tokens), runs))
            except KeyboardInterrupt:
                with running_lock:
                    for process in running:
                        kill_tree(process.pid)
                raise
            finally:
                spare_done.set()

        for run in results:
            if run.status == "passed":
                history[run.name] = round(run.seconds, 1)
        history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

        failed = [run for run in results if run.status == "failed"]
        known = [run for run in results if run.status == "known"]
        say(f"coverage runs: {len(results) - len(failed) - len(known)} passed, {len(failed)} failed, "
            f"{len(known)} known failures, builds and runs took {time.monotonic() - start:.0f} s "
            f"with {cpu_seconds['build']:.0f} s of processor time in the builds and "
            f"{cpu_seconds['run']:.0f} s in the runs")
        if failed:
            status = 1

        data = [str(run.data) for run in results if run.data.exists()]
        merged.unlink(missing_ok=True)
        if not data:
            say("coverage failed: no run wrote coverage data")
            return 1
        code, _ = run_logged(["verilator_coverage", "-write", str(merged)] + data,
                             settings.build / "merge.log", 600, settings.root)
        if code != 0 or not merged.exists():
            say(f"coverage failed: verilator_coverage could not merge the data [{settings.build / 'merge.log'}]")
            return 1

    if not merged.exists():
        say(f"coverage failed: {merged} is missing")
        return 1
    verdict = coverage_report.report(merged, settings.root, settings.root / settings.exclusions, settings.min,
                                     settings.build / "report.txt", say, settings.require_cover)
    if status:
        say("coverage failed: a test failed in the coverage runs")
    return 1 if status or not verdict else 0


if __name__ == "__main__":
    sys.exit(main())
