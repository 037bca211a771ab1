#!/usr/bin/env python3
"""Run the testbenches and flow checks in parallel and count the results.

Jobs start by the longest chain of expected time that they head, so that a
long build and the runs that wait for it start first and everything ends
together. A job may hold several job slots and may wait for other jobs."""

import argparse
import fnmatch
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
NAME_RE = re.compile(r"^[A-Za-z0-9_.-]+$")
PLACEHOLDER_RE = re.compile(r"\{[a-z_]*\}")


class Job:
    def __init__(self, name, kind, log):
        self.name = name
        self.kind = kind
        self.log = log
        self.command = None
        self.timeout = None
        self.setup_error = None
        self.status = None
        self.category = None
        self.reason = ""
        self.seconds = 0.0
        self.width = 1
        self.after = []
        self.needs = []
        self.known_names = [name]
        self.expected = 0.0
        self.rank = 0.0
        self.ended = False


# Test list

def parse_test_line(text):
    words = shlex.split(text, comments=True)
    if not words:
        return None
    if len(words) < 4:
        raise ValueError("needs a name, a file list, a top and a seed")
    name, files, top, seed = words[:4]
    if not NAME_RE.match(name):
        raise ValueError(f"bad test name {name!r}")
    if not re.fullmatch(r"\d+", seed):
        raise ValueError(f"seed {seed!r} is not a number")
    test = {"name": name, "files": files, "top": top, "seed": seed,
            "plusargs": [], "defines": [], "params": [],
            "timeout": None, "random_init": None}
    for word in words[4:]:
        if word.startswith("+") and len(word) > 1:
            test["plusargs"].append(word)
        elif word.startswith("-D") and len(word) > 2:
            test["defines"].append(word[2:])
        elif word.startswith("-G") and "=" in word:
            test["params"].append(word[2:])
        elif word.startswith("timeout=") and word[8:].isdigit():
            test["timeout"] = int(word[8:])
        elif word.startswith("random_init=") and len(word) > 12:
            test["random_init"] = word[12:]
        else:
            raise ValueError(f"cannot read option {word!r}")
    return test


def read_test_list(path):
    tests, errors = [], []
    seen = set()
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        try:
            test = parse_test_line(text)
        except ValueError as problem:
            errors.append((f"{path}:{number}", str(problem)))
            continue
        if test is None:
            continue
        if test["name"] in seen:
            errors.append((f"{path}:{number}", f"test {test['name']} is listed twice"))
            continue
        seen.add(test["name"])
        tests.append(test)
    return tests, errors


def read_known_failures(path):
    known = {}
    if not path.exists():
        return known
    for text in path.read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        name, _, reason = text.partition(" ")
        known[name] = reason.strip() or "no reason given"
    return known


# Command templates

def format_words(template, value, seed):
    words = []
    for word in shlex.split(template):
        words.append(shlex.quote(word.replace("{}", value).replace("{seed}", seed)))
    return " ".join(words)


def render(template, test, log, settings):
    for kind, form in (("random_init", settings.random_init_format),
                       ("defines", settings.define_format), ("params", settings.param_format)):
        if test[kind] and not form:
            raise ValueError(f"the test has {kind} but the simulator command has no form for them")
    values = {
        "{files}": shlex.quote(test["files"]),
        "{top}": shlex.quote(test["top"]),
        "{seed}": test["seed"],
        "{name}": shlex.quote(test["name"]),
        "{log}": shlex.quote(str(log)),
        "{plusargs}": " ".join(shlex.quote(p) for p in test["plusargs"]),
        "{defines}": " ".join(format_words(settings.define_format, d, test["seed"])
                              for d in test["defines"]),
        "{params}": " ".join(format_words(settings.param_format, p, test["seed"])
                             for p in test["params"]),
        "{random_init}": (format_words(settings.random_init_format, test["random_init"], test["seed"])
                          if test["random_init"] else ""),
    }
    unknown = [p for p in PLACEHOLDER_RE.findall(template) if p not in values]
    if unknown:
        raise ValueError(f"unknown placeholder {unknown[0]} in the simulator command")
    return PLACEHOLDER_RE.sub(lambda m: values[m.group(0)], template)


def listed_sources(root, file_list, seen=None):
    seen = set() if seen is None else seen
    path = root / file_list
    if path in seen or not path.is_file():
        return []
    seen.add(path)
    words = shlex.split(path.read_text(), comments=True)
    sources = []
    for index, word in enumerate(words):
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if word == "-F":
                nested = str((path.parent / nested).relative_to(root))
            sources += listed_sources(root, nested, seen)
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] not in ("-f", "-F")):
            sources.append(root / word)
    return sources


def defines_module(root, file_list, module):
    pattern = re.compile(rf"^\s*module\s+{re.escape(module)}\b", re.M)
    for source in listed_sources(root, file_list):
        if source.is_file() and pattern.search(source.read_text(errors="replace")):
            return True
    return False


# Running

running = set()
running_lock = threading.Lock()
print_lock = threading.Lock()


def run_command(job, root, log_limit):
    job.log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    # A job that holds several slots learns how many from JOB_SLOTS
    environment = dict(os.environ, JOB_SLOTS=str(job.width))
    with open(job.log, "wb") as log:
        log.write(f"# {job.command}\n".encode())
        log.flush()
        process = subprocess.Popen(["bash", "-c", job.command], cwd=root, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True, env=environment)
        with running_lock:
            running.add(process)
        stopped = None
        try:
            while process.poll() is None:
                if job.timeout and time.monotonic() - start > job.timeout:
                    stopped = "timeout"
                elif log_limit and job.log.stat().st_size > log_limit:
                    stopped = "log_limit"
                if stopped:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    if stopped == "log_limit":
                        os.truncate(job.log, log_limit)
                    break
                time.sleep(0.2)
        finally:
            with running_lock:
                running.discard(process)
    job.seconds = time.monotonic() - start
    return process.returncode, stopped


def scan_log(path, error_re, want_pass):
    first_error = None
    passed = False
    last = ""
    with open(path, errors="replace") as log:
        next(log, None)
        for line in log:
            text = line.strip()
            if not text:
                continue
            last = text
            if first_error is None and ((error_re and error_re.search(line)) or
                                        (want_pass and text == FAIL_LINE)):
                first_error = text
            if want_pass and text == PASS_LINE:
                passed = True
    return first_error, passed, last


def judge(job, returncode, stopped, settings):
    if stopped == "timeout":
        return "timeout", f"wall-clock limit of {job.timeout} s reached"
    if stopped == "log_limit":
        return "log_limit", f"log passed {settings.log_limit_mb} MB and the run was stopped"
    if returncode < 0 or returncode > 128:
        number = -returncode if returncode < 0 else returncode - 128
        return "crash", f"killed by signal {number}"
    want_pass = job.kind == "test" and not settings.build_only
    error_re = settings.error_re if job.kind == "test" else settings.check_error_re
    first_error, passed, last = scan_log(job.log, error_re, want_pass)
    if returncode != 0:
        detail = first_error or last or "no output"
        return "exit", f"exit code {returncode}: {detail[:160]}"
    if first_error:
        return "error_line", f"error line: {first_error[:160]}"
    if want_pass and not passed:
        return "no_pass_line", f"no '{PASS_LINE}' line"
    return None, ""


def execute(job, settings):
    failed_needs = [other.name for other in job.needs if other.status == "failed"]
    if failed_needs and not job.setup_error:
        job.setup_error = f"waits for {failed_needs[0]}, which failed"
    if job.setup_error:
        job.category, job.reason = "setup", job.setup_error
    else:
        try:
            returncode, stopped = run_command(job, settings.root, settings.log_limit_mb << 20)
            job.category, job.reason = judge(job, returncode, stopped, settings)
        except OSError as problem:
            job.category, job.reason = "setup", f"cannot run: {problem}"
    known = next((settings.known[name] for name in job.known_names if name in settings.known), None)
    if job.category is None:
        if known is not None:
            job.status = "failed"
            job.category = "listed_pass"
            job.reason = f"passes but is listed in {settings.known_path}; remove it from the list"
        else:
            job.status = "passed"
            if job.kind == "check" and settings.show_last_line:
                job.reason = scan_log(job.log, None, False)[2][:160]
    elif known is not None:
        job.status = "known"
        job.reason = f"{known} ({job.reason})"
    else:
        job.status = "failed"
    report(job)
    return job


def report(job):
    word = {"passed": "PASS", "failed": "FAIL", "known": "KNOWN"}[job.status]
    text = f"{word:<6} {job.name:<32} {job.seconds:7.1f} s"
    if job.reason:
        text += f"  {job.reason}"
    if job.status != "passed" and job.log.exists():
        text += f"  [{job.log}]"
    with print_lock:
        print(text, flush=True)


# Selection

def build_jobs(settings):
    jobs, names = [], set()

    def add(job):
        if job.name in names:
            job.setup_error = "named twice in this run"
        names.add(job.name)
        jobs.append(job)

    for name, command in settings.check:
        job = Job(name, "check", settings.build / f"{name}.log")
        job.command = command
        job.timeout = settings.check_timeout
        add(job)

    # A check of each selected test of a list, such as its coverage run
    for patterns, prefix, template in settings.each:
        list_path = settings.root / settings.each_list
        if not list_path.exists():
            job = Job(prefix + "list", "check", settings.build / f"{prefix}list.log")
            job.setup_error = f"test list {settings.each_list} is missing"
            add(job)
            continue
        tests, errors = read_test_list(list_path)
        for where, problem in errors:
            job = Job(prefix + where, "check", settings.build / f"{prefix}list.log")
            job.setup_error = problem
            add(job)
        picked = []
        for pattern in [word.strip() for word in patterns.split(",") if word.strip()]:
            hits = [test for test in tests if fnmatch.fnmatchcase(test["name"], pattern)]
            if not hits:
                job = Job(prefix + pattern, "check", settings.build / f"{prefix}list.log")
                job.setup_error = f"no test in {settings.each_list} is named {pattern}"
                add(job)
            picked += [test for test in hits if test not in picked]
        for test in picked:
            name = prefix + test["name"]
            job = Job(name, "check", settings.build / f"{name}.log")
            job.command = template.replace("{name}", test["name"])
            job.timeout = max(test["timeout"] or 0, settings.each_timeout)
            job.known_names.append(test["name"])
            add(job)

    if settings.test_list:
        list_path = Path(settings.test_list)
        if not (settings.root / list_path).exists():
            job = Job(str(list_path), "test", settings.build / "test" / "tests.list.log")
            job.setup_error = f"test list {list_path} is missing"
            add(job)
            tests, errors = [], []
        else:
            tests, errors = read_test_list(settings.root / list_path)
        for where, problem in errors:
            job = Job(where, "test", settings.build / "test" / "tests.list.log")
            job.setup_error = problem
            add(job)
        wanted = [w for w in (settings.tests or "").split(",") if w.strip()]
        if wanted:
            picked = []
            for pattern in wanted:
                hits = [t for t in tests if fnmatch.fnmatchcase(t["name"], pattern.strip())]
                if not hits:
                    job = Job(pattern, "test", settings.build / "test" / f"{pattern}.log")
                    job.setup_error = f"no test in {list_path} is named {pattern}"
                    add(job)
                picked += [t for t in hits if t not in picked]
            tests = picked
        template = settings.build_cmd if settings.build_only else settings.sim_cmd
        extra = shlex.split(settings.plusargs)
        bad = [word for word in extra if not (word.startswith("+") and len(word) > 1)]
        if bad:
            job = Job("plusargs", "test", settings.build / "test" / "plusargs.log")
            job.setup_error = f"{bad[0]!r} is not a plusarg"
            add(job)
            tests = []
        for test in tests:
            test["plusargs"] = extra + test["plusargs"]
            job = Job(test["name"], "test", settings.build / "test" / f"{test['name']}.log")
            job.timeout = test["timeout"] or settings.timeout
            if not template:
                job.setup_error = "no simulator command was given (run through make)"
            elif not (settings.root / test["files"]).is_file():
                job.setup_error = f"file list {test['files']} is missing"
            elif test["random_init"] and not defines_module(settings.root, test["files"],
                                                            test["random_init"]):
                # The simulator takes an unknown module here without a word.
                job.setup_error = f"random_init names {test['random_init']}, which no file of the list defines"
            else:
                try:
                    job.command = render(template, test, job.log, settings)
                except ValueError as problem:
                    job.setup_error = str(problem)
            add(job)

    return jobs


def link_jobs(jobs, settings):
    """Widths and waits of the jobs, with a setup error for a wait that
    names no job or closes a loop."""
    for pattern, width in settings.width:
        for job in jobs:
            if fnmatch.fnmatchcase(job.name, pattern):
                job.width = max(1, min(width, settings.jobs))
    for pattern, needed in settings.after:
        waiting = [job for job in jobs if fnmatch.fnmatchcase(job.name, pattern)]
        needs = [job for job in jobs if fnmatch.fnmatchcase(job.name, needed)]
        for job in waiting:
            if not needs:
                job.setup_error = job.setup_error or f"waits for {needed}, which names no job of this run"
            job.needs += [other for other in needs if other is not job and other not in job.needs]
    state = {}

    def visit(job):
        if state.get(job.name) == "done":
            return True
        if state.get(job.name) == "open":
            return False
        state[job.name] = "open"
        ok = all(visit(other) for other in job.needs)
        if not ok:
            job.setup_error = job.setup_error or "its waits close a loop"
        state[job.name] = "done"
        return ok

    for job in jobs:
        visit(job)
    for job in jobs:
        if job.setup_error and job.needs:
            job.needs = []


def rank_jobs(jobs, history, table):
    """Expected seconds of each job and the longest chain it heads.

    The time of the last run in this build folder comes first, then the
    table of measured times, then a quarter of the job's limit, which is some
    four times its time."""
    for job in jobs:
        if job.name in history:
            job.expected = history[job.name]
        elif job.name in table:
            job.expected = table[job.name]
        else:
            job.expected = (job.timeout or 600) / 4
    waiters = {job.name: [] for job in jobs}
    for job in jobs:
        for other in job.needs:
            waiters[other.name].append(job)
    done = {}

    def chain(job):
        if job.name not in done:
            done[job.name] = job.expected + max((chain(other) for other in waiters[job.name]), default=0.0)
        return done[job.name]

    for job in jobs:
        job.rank = chain(job)


def read_times(path):
    """Table of measured seconds: a job name and its time on each line."""
    table = {}
    if not path or not path.exists():
        return table
    for text in path.read_text().splitlines():
        words = text.split("#", 1)[0].split()
        if len(words) >= 2:
            try:
                table[words[0]] = float(words[1])
            except ValueError:
                pass
    return table


def write_times(history_path, table_path):
    try:
        history = json.loads(history_path.read_text())
    except (OSError, ValueError) as problem:
        print(f"error: no times to write: {problem}")
        return 1
    lines = ["# Seconds of each job in the last runs of the test runner (make ci-times)"]
    lines += [f"{name} {seconds}" for name, seconds in sorted(history.items(), key=lambda item: (-item[1], item[0]))]
    table_path.write_text("\n".join(lines) + "\n")
    print(f"wrote the times of {len(history)} jobs to {table_path}")
    return 0


def schedule(jobs, settings):
    """Start every job once the jobs it waits for have ended, the longest
    chain first, each when its slots are free.

    A job that does not fit holds back the jobs behind it, except those
    expected to end before it can start, so that a wide build is not starved
    and its slots do not stand idle meanwhile."""
    total = max(1, settings.jobs)
    pending = sorted(jobs, key=lambda job: -job.rank)
    running = {}
    condition = threading.Condition()
    free = total

    def work(job):
        try:
            execute(job, settings)
        except Exception as problem:  # a fault of the runner itself fails the job
            job.status, job.category, job.reason = "failed", "setup", f"runner error: {problem!r}"
            report(job)
        finally:
            with condition:
                job.ended = True
                condition.notify_all()

    with condition:
        while pending or running:
            now = time.monotonic()
            for job in [job for job in running if job.ended]:
                free += running.pop(job)[1]
            blocked_until = None
            for job in list(pending):
                if not all(other.ended for other in job.needs):
                    continue
                width = job.width
                if blocked_until is not None and now + job.expected > blocked_until:
                    continue
                if width > free:
                    if blocked_until is None:
                        # When enough running jobs should have ended for this one
                        slots = free
                        blocked_until = now
                        for end, held in sorted((start + other.expected, held)
                                                for other, (start, held) in running.items()):
                            if slots >= width:
                                break
                            slots += held
                            blocked_until = max(now, end)
                    continue
                pending.remove(job)
                free -= width
                running[job] = (now, width)
                threading.Thread(target=work, args=(job,), daemon=True).start()
            if pending or running:
                condition.wait(timeout=5.0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", dest="test_list", help="test list, one test a line")
    parser.add_argument("--tests", default=os.environ.get("TESTS", ""),
                        help="comma-separated names or patterns of the tests to run")
    parser.add_argument("--check", nargs=2, action="append", default=[], metavar=("NAME", "COMMAND"),
                        help="a shell command that passes on exit code 0")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", "build"))
    parser.add_argument("--root", default=".")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds a test")
    parser.add_argument("--check-timeout", type=int, default=900, help="seconds a check")
    parser.add_argument("--log-limit-mb", type=int, default=200,
                        help="stop a run whose log grows past this size")
    parser.add_argument("--build-only", action="store_true",
                        help="only build each test with the build command")
    parser.add_argument("--plusargs", default="",
                        help="plusargs given ahead of each listed test's own, so they take precedence")
    parser.add_argument("--results", help="JSON file for the results")
    parser.add_argument("--show-last-line", action="store_true",
                        help="print the last log line of a check that passes")
    parser.add_argument("--each", nargs=3, action="append", default=[], metavar=("TESTS", "PREFIX", "COMMAND"),
                        help="a check named PREFIX+test for each test of --each-list that the comma-separated "
                             "patterns TESTS select; {name} in COMMAND is the test's name")
    parser.add_argument("--each-list", default="dv/tests.list", help="test list of --each")
    parser.add_argument("--each-timeout", type=int, default=0,
                        help="least limit in seconds of a check of --each, which has the test's own if larger")
    parser.add_argument("--width", nargs=2, action="append", default=[], metavar=("JOBS", "SLOTS"),
                        help="jobs whose names match JOBS hold SLOTS job slots (at most -j), given to them "
                             "as JOB_SLOTS")
    parser.add_argument("--after", nargs=2, action="append", default=[], metavar=("JOBS", "NEEDED"),
                        help="jobs whose names match JOBS start after every job that NEEDED matches has "
                             "ended, and fail unrun when one of them failed")
    parser.add_argument("--times", help="table of measured seconds of each job, to order a run that has no "
                                        "times of its own")
    parser.add_argument("--write-times", metavar="TABLE",
                        help="write the times of the last runs in --build as the table and stop")
    args = parser.parse_args()

    if args.write_times:
        return write_times(Path(args.build) / "test" / "durations.json", Path(args.write_times))

    args.root = Path(args.root).resolve()
    args.build = Path(args.build)
    args.sim_cmd = os.environ.get("SIM_CMD", "")
    args.build_cmd = os.environ.get("SIM_BUILD_CMD", "")
    args.define_format = os.environ.get("SIM_DEFINE_FORMAT", "")
    args.param_format = os.environ.get("SIM_PARAM_FORMAT", "")
    args.random_init_format = os.environ.get("SIM_RANDOM_INIT_FORMAT", "")
    error_pattern = os.environ.get("SIM_ERROR_PATTERN", "")
    check_pattern = os.environ.get("CHECK_ERROR_PATTERN", "")
    args.error_re = re.compile(error_pattern) if error_pattern else None
    args.check_error_re = re.compile(check_pattern) if check_pattern else None
    args.known_path = args.known
    args.known = read_known_failures(args.root / args.known)
    args.jobs = max(1, args.jobs)
    try:
        args.width = [(pattern, int(slots)) for pattern, slots in args.width]
    except ValueError:
        parser.error("--width takes a number of slots")

    jobs = build_jobs(args)
    for job in jobs:
        if job.kind == "test" and job.setup_error is None and args.error_re is None:
            job.setup_error = "no error pattern for the simulator log was given (run through make)"

    history_path = args.build / "test" / "durations.json"
    try:
        history = json.loads(history_path.read_text())
    except (OSError, ValueError):
        history = {}

    link_jobs(jobs, args)
    rank_jobs(jobs, history, read_times(args.root / args.times if args.times else None))

    try:
        schedule(jobs, args)
    except KeyboardInterrupt:
        with running_lock:
            for process in running:
                os.killpg(process.pid, signal.SIGKILL)
        raise

    for job in jobs:
        if job.command and job.category != "setup":
            history[job.name] = round(job.seconds, 1)
    history_path.parent.mkdir(parents=True, exist_ok=True)
    history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

    if args.results:
        Path(args.results).parent.mkdir(parents=True, exist_ok=True)
        Path(args.results).write_text(json.dumps(
            [{"name": job.name, "kind": job.kind, "status": job.status, "category": job.category,
              "reason": job.reason, "seconds": round(job.seconds, 1), "log": str(job.log)}
             for job in jobs], indent=1) + "\n")

    passed = sum(job.status == "passed" for job in jobs)
    failed = sum(job.status == "failed" for job in jobs)
    known = [job.name for job in jobs if job.status == "known"]
    if not jobs:
        print("FAIL   nothing was selected to run")
        failed = 1
    print(f"{len(known)} known failures" + (": " + ", ".join(sorted(known)) if known else ""))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
