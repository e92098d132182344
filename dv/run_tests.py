#!/usr/bin/env python3
"""Test runner for the lists in dv/tests/*.txt."""

import argparse
import hashlib
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_SEED = 1
DEFAULT_DUT = "rft_rdc"
SLOW_TIMEOUT_FACTOR = 4


class ListError(Exception):
    pass


@dataclass
class Test:
    name: str
    filelist: str
    top: str
    source: str
    params: list = field(default_factory=list)
    plusargs: list = field(default_factory=list)
    defines: list = field(default_factory=list)
    pre: str = ""
    post: str = ""
    randinit: str = ""
    known: bool = False
    slow: bool = False

    @property
    def seed(self):
        for plusarg in self.plusargs:
            match = re.match(r"^\+seed=(\d+)$", plusarg)
            if match:
                return int(match.group(1))
        return DEFAULT_SEED


def parse_line(text, source):
    """One test line: NAME FILELIST TOP then options in any order."""
    words = shlex.split(text)
    if len(words) < 3:
        raise ListError(f"{source}: expected NAME FILELIST TOP, got '{text}'")
    test = Test(name=words[0], filelist=words[1], top=words[2], source=source)
    if not re.match(r"^[A-Za-z0-9_.-]+$", test.name):
        raise ListError(f"{source}: test name '{test.name}' is not a plain word")
    for word in words[3:]:
        if re.match(r"^-G[A-Za-z_]\w*=\S+$", word):
            test.params.append(word)
        elif re.match(r"^\+\S+$", word):
            test.plusargs.append(word)
        elif re.match(r"^DEFINE=[A-Za-z_]\w*(=\S*)?$", word):
            test.defines.append(word[len("DEFINE="):])
        elif word.startswith("PRE:"):
            test.pre = word[len("PRE:"):]
        elif word.startswith("POST:"):
            test.post = word[len("POST:"):]
        elif word == "@randinit":
            test.randinit = DEFAULT_DUT
        elif re.match(r"^@randinit:\w+$", word):
            test.randinit = word.split(":", 1)[1]
        elif word == "@known":
            test.known = True
        elif word == "@slow":
            test.slow = True
        else:
            raise ListError(f"{source}: field '{word}' of test {test.name} is not understood")
    if not any(re.match(r"^\+seed=\d+$", plusarg) for plusarg in test.plusargs):
        test.plusargs.append(f"+seed={DEFAULT_SEED}")
    return test


# dv/tests holds the cover plan's bin exclusions next to the test lists
NOT_TEST_LISTS = ("cover_excluded.txt",)


def read_lists(root, names):
    """Every test of dv/tests/*.txt, or of the lists named."""
    test_dir = root / "dv" / "tests"
    if names:
        paths = [test_dir / name for name in names]
    else:
        paths = sorted(path for path in test_dir.glob("*.txt") if path.name not in NOT_TEST_LISTS)
    tests = []
    seen = {}
    for path in paths:
        if not path.is_file():
            raise ListError(f"{path} does not exist")
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            test = parse_line(text, f"{path.relative_to(root)}:{number}")
            if test.name in seen:
                raise ListError(f"{test.source}: test {test.name} is also defined at {seen[test.name]}")
            seen[test.name] = test.source
            for relative in (test.filelist, test.pre, test.post):
                if relative and not (root / relative).is_file():
                    raise ListError(f"{test.source}: {relative} does not exist")
            tests.append(test)
    return tests


def fill(template, values):
    """Replaces {field} in a command template with shell-quoted words."""

    def replace(match):
        key = match.group(1)
        if key not in values:
            raise ListError(f"unknown field {{{key}}} in command '{template}'")
        value = values[key]
        if isinstance(value, list):
            return " ".join(shlex.quote(item) for item in value)
        return shlex.quote(str(value))

    return re.sub(r"\{(\w+)\}", replace, template)


# The Makefile sets the simulator's commands by its SIM variable, as templates
# with the fields {top} {filelist} {params} {defines} {plusargs} {seed} {dut}
# {build} {dir} {jobs}. RFT_SIM_BUILD is run once per distinct build and may be
# empty, and RFT_SIM_FAIL is a pattern of the simulator's error messages.
class Runner:
    def __init__(self, args, root):
        self.args = args
        self.root = root
        self.out = Path(args.out).resolve()
        self.build_template = os.environ.get("RFT_SIM_BUILD", "")
        self.run_template = os.environ.get("RFT_SIM_RUN", "")
        self.randinit_build = os.environ.get("RFT_SIM_RANDINIT_BUILD", "")
        self.randinit_run = os.environ.get("RFT_SIM_RANDINIT_RUN", "")
        self.fail_pattern = os.environ.get("RFT_SIM_FAIL", "")
        if not self.run_template or not self.fail_pattern:
            raise ListError("RFT_SIM_RUN and RFT_SIM_FAIL are not set: run the tests through make")
        self.fail_re = re.compile(self.fail_pattern, re.MULTILINE)
        self.build_locks = {}
        self.build_results = {}
        self.build_slots = threading.Semaphore(max(1, args.builds))
        self.lock = threading.Lock()
        self.print_lock = threading.Lock()

    def values(self, test, test_dir, build_dir):
        defines = [f"+define+{define}" for define in test.defines]
        plusargs = test.plusargs + [f"+casedir={test_dir}"]
        return {
            "top": test.top,
            "filelist": str(self.root / test.filelist),
            "params": test.params,
            "defines": defines,
            "plusargs": plusargs,
            "seed": test.seed,
            "dut": test.randinit or DEFAULT_DUT,
            "build": str(build_dir),
            "dir": str(test_dir),
            "jobs": self.args.build_jobs,
        }

    def build_key(self, test):
        """A random start state shares the build unless the simulator builds it in."""
        words = [test.filelist, test.top, " ".join(test.params), " ".join(test.defines)]
        words.append(test.randinit if test.randinit and self.randinit_build else "")
        return hashlib.sha256("\n".join(words).encode()).hexdigest()[:16]

    def timeout(self, test):
        return self.args.timeout * (SLOW_TIMEOUT_FACTOR if test.slow else 1)

    def execute(self, command, cwd, log, timeout):
        """Runs one shell command, appending its output to the log."""
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=cwd,
            stdin=subprocess.DEVNULL,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            stdout, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator runs under a shell, so the whole group is ended.
            os.killpg(process.pid, signal.SIGKILL)
            stdout, _ = process.communicate()
            output = stdout.decode(errors="replace") if stdout else ""
            log.write(output)
            log.write(f"\n(time-out after {timeout} s)\n")
            return None, output
        output = stdout.decode(errors="replace")
        log.write(output)
        log.write(f"(exit {process.returncode})\n")
        log.flush()
        return process.returncode, output

    def build(self, test, values):
        """Builds once per set of sources, top, parameters and defines."""
        if not self.build_template:
            return "ok", ""
        key = self.build_key(test)
        with self.lock:
            lock = self.build_locks.setdefault(key, threading.Lock())
        with lock:
            if key in self.build_results:
                return self.build_results[key]
            build_dir = Path(values["build"])
            build_dir.mkdir(parents=True, exist_ok=True)
            template = self.build_template
            if test.randinit and self.randinit_build:
                template += " " + self.randinit_build
            command = fill(template, values)
            limit = self.args.build_timeout or self.timeout(test)
            with self.build_slots, open(build_dir / "build.log", "w") as log:
                code, output = self.execute(command, build_dir, log, limit)
            if code is None:
                result = ("timeout", f"build time-out, see {build_dir / 'build.log'}")
            elif code != 0 or self.fail_re.search(output):
                result = ("build", f"build failed, see {build_dir / 'build.log'}")
            else:
                result = ("ok", "")
            self.build_results[key] = result
            return result

    def run_test(self, test):
        start = time.monotonic()
        test_dir = self.out / test.name
        test_dir.mkdir(parents=True, exist_ok=True)
        for stale in ("result.json", "test.log", "sim.log"):
            (test_dir / stale).unlink(missing_ok=True)
        build_dir = self.out / "_build" / self.build_key(test)
        values = self.values(test, test_dir, build_dir)
        status, reason = "pass", ""
        with open(test_dir / "test.log", "w") as log:
            log.write(f"test {test.name} from {test.source}, seed {test.seed}\n")
            if test.pre:
                command = f"python3 {shlex.quote(str(self.root / test.pre))} --dir {shlex.quote(str(test_dir))} --seed {test.seed}"
                code, _ = self.execute(command, test_dir, log, self.timeout(test))
                if code is None:
                    status, reason = "timeout", "PRE time-out"
                elif code != 0:
                    status, reason = "pre", f"PRE exited {code}"
            if status == "pass":
                build_status, build_reason = self.build(test, values)
                if build_status != "ok":
                    status, reason = build_status, build_reason
                    log.write(build_reason + "\n")
            if status == "pass":
                template = self.run_template
                if test.randinit and self.randinit_run:
                    template += " " + self.randinit_run
                command = fill(template, values)
                code, output = self.execute(command, test_dir, log, self.timeout(test))
                (test_dir / "sim.log").write_text(output)
                status, reason = self.judge(code, output)
            if status == "pass" and test.post:
                command = f"python3 {shlex.quote(str(self.root / test.post))} --dir {shlex.quote(str(test_dir))}"
                code, _ = self.execute(command, test_dir, log, self.timeout(test))
                if code is None:
                    status, reason = "timeout", "POST time-out"
                elif code != 0:
                    status, reason = "post", f"POST exited {code}"
            log.write(f"result: {status} {reason}\n")
        seconds = time.monotonic() - start
        result = {"name": test.name, "status": status, "reason": reason, "seconds": round(seconds, 1), "known": test.known}
        (test_dir / "result.json").write_text(json.dumps(result, indent=1) + "\n")
        return result

    def judge(self, code, output):
        if code is None:
            return "timeout", "simulation time-out"
        lines = output.splitlines()
        if any("TEST FAILED" in line for line in lines):
            return "fail", "TEST FAILED in the log"
        failure = self.fail_re.search(output)
        if failure:
            return "fail", "simulator reported: " + failure.group(0).strip()
        if code != 0:
            return "fail", f"simulator exited {code}"
        if not any(line.strip().startswith("TEST PASSED") for line in lines):
            return "fail", "no TEST PASSED line"
        return "pass", ""


def label(result):
    if result["known"]:
        return "KNOWN-PASS" if result["status"] == "pass" else "KNOWN-FAIL"
    return "PASS" if result["status"] == "pass" else "FAIL"


def lint_tests(tests, root):
    """Checks each testbench build once with slang and the options of dv/lint/."""
    options_file = root / "dv" / "lint" / "slang_tb.args"
    if not options_file.is_file():
        print(f"lint: {options_file} is missing")
        return 1
    builds = {}
    for test in tests:
        key = (test.filelist, test.top, tuple(test.params), tuple(test.defines))
        builds.setdefault(key, test.name)
    failed = 0
    for (filelist, top, params, defines), name in sorted(builds.items()):
        command = ["slang", "-f", str(options_file), "--top", top, "-F", str(root / filelist)]
        for param in params:
            command += ["-G", param[2:]]
        for define in defines:
            command += ["-D", define]
        result = subprocess.run(command, cwd=root, stdin=subprocess.DEVNULL, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        state = "ok" if result.returncode == 0 else "FAIL"
        print(f"lint {state}: {top} from {filelist} {' '.join(params)} (as in {name})")
        if result.returncode != 0:
            failed += 1
            print(result.stdout.decode(errors="replace"))
    if not builds:
        print("lint: no testbench build in the test lists")
    print(f"lint: {len(builds) - failed} testbench builds ok, {failed} failed")
    return 1 if failed or not builds else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="tests to run, slow ones included (default: all but @slow)")
    parser.add_argument("--root", default=str(ROOT), help="repository to test")
    parser.add_argument("--out", default=str(ROOT / "build" / "tests"), help="folder of the test folders")
    parser.add_argument("--lists", nargs="*", default=[], help="test lists in dv/tests/ (default: all)")
    parser.add_argument("--all", action="store_true", help="include @slow tests")
    parser.add_argument("--top", default="", help="only the tests of this testbench top")
    parser.add_argument("--params", default=None, help="only the tests with exactly these -G parameters")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-jobs", type=int, default=2, help="jobs of one simulator build")
    parser.add_argument("--builds", type=int, default=2, help="simulator builds at once")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per step, four times for @slow")
    parser.add_argument("--build-timeout", type=int, default=0, help="seconds per build (default: as a step)")
    parser.add_argument("--list", action="store_true", help="print the selected tests and stop")
    parser.add_argument("--lint", action="store_true", help="check every testbench build with slang")
    args = parser.parse_args()
    root = Path(args.root).resolve()

    try:
        tests = read_lists(root, args.lists)
    except ListError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    if args.lint:
        return lint_tests(tests, root)

    if args.names:
        by_name = {test.name: test for test in tests}
        missing = [name for name in args.names if name not in by_name]
        if missing:
            print("error: no test named " + ", ".join(missing))
            print("0 passed, 1 failed")
            return 1
        selected = [by_name[name] for name in args.names]
    else:
        selected = [test for test in tests if args.all or not test.slow]
    if args.top:
        selected = [test for test in selected if test.top == args.top]
    if args.params is not None:
        selected = [test for test in selected if " ".join(test.params) == args.params]

    if args.list:
        for test in selected:
            tags = " ".join(tag for tag, on in (("@known", test.known), ("@slow", test.slow), ("@randinit", bool(test.randinit))) if on)
            print(f"{test.name:32} {test.top:20} {test.source} {tags}")
        return 0

    try:
        runner = Runner(args, root)
    except ListError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    # The first test of every build goes first, so that different builds run
    # side by side instead of every worker waiting on the same one.
    firsts, rest, keys = [], [], set()
    for test in selected:
        key = runner.build_key(test)
        (rest if key in keys else firsts).append(test)
        keys.add(key)
    selected = firsts + rest

    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(runner.run_test, test): test for test in selected}
        for future in as_completed(futures):
            test = futures[future]
            try:
                result = future.result()
            except Exception as error:  # a crash of the runner is a failure, never a skip
                result = {"name": test.name, "status": "error", "reason": repr(error), "seconds": 0, "known": test.known}
            results.append(result)
            line = f"{label(result):10} {result['name']} ({result['seconds']} s)"
            if result["status"] != "pass":
                line += f": {result['reason']}"
            print(line, flush=True)

    passed = sum(1 for result in results if result["status"] == "pass")
    failed = sum(1 for result in results if result["status"] != "pass" and not result["known"])
    known = sorted(result["name"] for result in results if result["known"] and result["status"] != "pass")
    known_passing = sorted(result["name"] for result in results if result["known"] and result["status"] == "pass")
    if known_passing:
        print("known issues that now pass: " + ", ".join(known_passing))
    if known:
        print("known issues: " + ", ".join(known))
    if not results:
        print("no test ran")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
