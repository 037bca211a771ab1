#!/usr/bin/env python3
"""Coverage in Verilator, in three steps that the test runner schedules:
build the selected tests, run one test, and merge the data and judge it."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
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
    """Cores shared by the builds."""

    def __init__(self, count):
        self.free = count
        self.total = count
        self.condition = threading.Condition()

    def take(self, count):
        with self.condition:
            count = min(count, self.total)
            self.condition.wait_for(lambda: self.free >= count)
            self.free -= count
        return count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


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


def list_defines(root, file_list):
    """Defines of a file list, as Verilator options."""
    return [value.replace("+define+", "-D", 1) for kind, value in list_words(root, file_list)
            if kind == "word" and value.startswith("+define+")]


def library_build_name(settings, test):
    """Name of the library build that a test links. Every testbench whose
    file list and row give the same defines shares one library."""
    defines = sorted(set(list_defines(settings.root, test["files"]) + ["-D" + name for name in test["defines"]]))
    digest = hashlib.sha1(" ".join(defines).encode()).hexdigest()[:6]
    return f"{settings.library.top}-{digest}"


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
            defines = list_defines(settings.root, self.files)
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
    jobs = tokens.take(settings.build_jobs)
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
            jobs = tokens.take(settings.build_jobs)
            code, more = compile_objects(build, settings, jobs, build.top)
            cpu += more
        judge_build(build, settings, code, cpu, stamp, digest)
    finally:
        if jobs:
            tokens.give(jobs)
        report_build(build, start)


# Runs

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


def data_path(settings, name):
    return settings.build / "data" / f"{name}.dat"


def run_one(settings, name):
    """Run one test on its build; its data stays only when it passed."""
    tests, problems = select_tests(settings)
    test = next((test for test in tests if test["name"] == name), None)
    if test is None:
        say(f"coverage: {name} is not among the selected tests")
        return 1
    build = Build(build_name(test), test, settings.build / "builds" / build_name(test))
    stamp = build.folder / "stamp"
    if not (build.binary.exists() and stamp.exists()):
        say(f"coverage: build {build.name} is missing or failed, so {name} cannot run")
        return 1
    data = data_path(settings, name)
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    # A run ends at its 20th error, as in make test
    command = [str(build.binary.resolve()), f"+verilator+seed+{test['seed']}", "+verilator+error+limit+20"]
    if test["random_init"]:
        command.append("+verilator+rand+reset+2")
    command += test["plusargs"] + [f"+verilator+coverage+file+{data.resolve()}"]
    log = settings.build / "test" / f"{name}.log"
    code, cpu = run_logged(command, log, None, settings.root, "run")
    passed, first_error = judge_log(log, settings.error_re)
    reason = None
    if code != 0:
        reason = f"exit code {code}" + (f": {first_error[:140]}" if first_error else "")
    elif first_error:
        reason = f"error line: {first_error[:140]}"
    elif not passed:
        reason = f"no '{PASS_LINE}' line"
    elif not data.exists():
        reason = "no coverage data written"
    if reason:
        data.unlink(missing_ok=True)
        say(f"coverage: {name} failed, {reason} [{log}]")
        return 1
    say(f"coverage: {name} passed, {cpu:.1f} s of processor time")
    return 0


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


def build_all(settings, tests):
    """Build every build that the selected tests need, the libraries first."""
    builds = {}
    for test in tests:
        name = build_name(test)
        if name not in builds:
            builds[name] = Build(name, test, settings.build / "builds" / name)
            if settings.library and uses_list(settings.root, test["files"], settings.library.files):
                library_name = library_build_name(settings, test)
                if library_name not in builds:
                    builds[library_name] = Build(library_name, test, settings.build / "builds" / library_name,
                                                 settings.library)
                builds[name].library = builds[library_name]

    # Data of earlier runs must not count
    for old in (settings.build / "data").glob("*.dat"):
        old.unlink()

    start = time.monotonic()
    tokens = Tokens(max(1, settings.jobs))
    order = sorted(builds.values(), key=lambda build: not build.library_of)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(order)) as pool:
        try:
            list(pool.map(lambda build: do_build(build, settings, tokens), order))
        except KeyboardInterrupt:
            with running_lock:
                for process in running:
                    kill_tree(process.pid)
            raise
    failed = [build for build in order if not build.ok]
    say(f"coverage builds: {len(order) - len(failed)} of {len(order)} built in {time.monotonic() - start:.0f} s "
        f"on {settings.jobs} cores, {cpu_seconds['build']:.0f} s of processor time")
    return 1 if failed else 0


def merge_and_judge(settings, tests):
    """Merge the data of every selected run and judge the figures. A run
    without data fails the step, unless it is a known failure."""
    merged = settings.build / "merged.dat"
    status = 0
    data = []
    for test in tests:
        path = data_path(settings, test["name"])
        # a test may be a known failure in its coverage run alone, under the seed of Verilator
        known = next((settings.known[name] for name in (settings.run_prefix + test["name"], test["name"])
                      if name in settings.known), None)
        if path.exists():
            data.append(str(path))
        elif known is not None:
            say(f"coverage: {test['name']} is a known failure and wrote no data: {known}")
        else:
            say(f"coverage: {test['name']} wrote no data, so its run failed or did not run")
            status = 1
    merged.unlink(missing_ok=True)
    if not data:
        say("coverage failed: no run wrote coverage data")
        return 1
    code, _ = run_logged(["verilator_coverage", "-write", str(merged)] + data,
                         settings.build / "merge.log", 600, settings.root)
    if code != 0 or not merged.exists():
        say(f"coverage failed: verilator_coverage could not merge the data [{settings.build / 'merge.log'}]")
        return 1
    say(f"coverage: merged the data of {len(data)} of {len(tests)} runs")
    verdict = judge(settings)
    if status:
        say("coverage failed: a selected run wrote no data")
    return 1 if status or not verdict else 0


def judge(settings):
    merged = settings.build / "merged.dat"
    if not merged.exists():
        say(f"coverage failed: {merged} is missing")
        return False
    return coverage_report.report(merged, settings.root, settings.root / settings.exclusions, settings.min,
                                  settings.build / "report.txt", say, settings.require_cover)


def main():
    signal.signal(signal.SIGTERM, stop)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("build", "run", "merge", "report"),
                        help="build the selected tests, run the one --run names, merge and judge the data "
                             "of every selected run, or judge the merged data of the last run again")
    parser.add_argument("--run", help="test that the run step runs")
    parser.add_argument("--list", dest="test_list", default="dv/tests.list")
    parser.add_argument("--tests", required=True, help="comma-separated names or patterns of the selected tests")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--run-prefix", default="coverage/run/",
                        help="name of a run's job in front of its test, under which it may be a known failure")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("-j", "--jobs", type=int,
                        default=int(os.environ.get("JOB_SLOTS", "0")) or os.cpu_count() or 1,
                        help="cores of the build step, by default the runner's JOB_SLOTS")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compiler jobs of one build, by default every core of the step")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds a build")
    parser.add_argument("--verilator-flags", default="", help="further Verilator options")
    parser.add_argument("--make-flags", default="", help="variables for the make of each build")
    parser.add_argument("--library", default="",
                        help="MODULE=LIST[,LIST]: build the module once as a library for every test whose "
                             "file list includes the last LIST")
    parser.add_argument("--error-pattern", default=r"^%(Error|Fatal)|^(ERROR|FATAL)\b|: error:")
    parser.add_argument("--min", type=float, default=90.0, help="least percentage of lines and branches")
    parser.add_argument("--require-cover", action="append", default=[],
                        help="pattern of RTL cover properties (instance.label) of which one must be hit")
    settings = parser.parse_args()

    settings.root = Path.cwd()
    settings.build = Path(settings.build)
    settings.verilator_flags = settings.verilator_flags.split()
    settings.library = Library(settings.library) if settings.library else None
    settings.known = run_tests.read_known_failures(settings.root / settings.known)
    settings.error_re = re.compile(settings.error_pattern)
    settings.build_jobs = settings.build_jobs or settings.jobs

    if settings.step == "report":
        return 0 if judge(settings) else 1

    tests, problems = select_tests(settings)
    for where, problem in problems:
        say(f"FAIL   {where}: {problem}")
    if problems or not tests:
        say("coverage failed: the test selection does not read")
        return 1
    if settings.step == "build":
        return build_all(settings, tests)
    if settings.step == "run":
        if not settings.run:
            say("coverage: the run step needs --run TEST")
            return 1
        return run_one(settings, settings.run)
    return merge_and_judge(settings, tests)


if __name__ == "__main__":
    sys.exit(main())
