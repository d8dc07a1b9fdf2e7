#!/usr/bin/env python3
"""Build and run the tests listed in dv/tests.txt."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
from pathlib import Path

BUILD_TIMEOUT = 900
RUN_TIMEOUT = 600
# A scenario script builds the top-level testbench inside its own run when it is out of date
SCRIPT_BUILD_TIMEOUT = 1800
DEFAULT_SEED = 1


def read_tests(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = shlex.split(line, comments=True)
        if not words:
            continue
        known = words[-1] == "known"
        if known:
            words = words[:-1]
        if len(words) >= 4 and words[1] == "verilator":
            name, kind, top, file_list, *args = words
        elif len(words) >= 3 and words[1] == "python":
            name, kind, top, *args = words
            file_list = None
        else:
            sys.exit(f"{path}:{number}: cannot parse '{line}'")
        tests.append(dict(name=name, kind=kind, top=top, file_list=file_list, args=args, known=known))
    return tests


def judge(name, returncode, output):
    if returncode != 0:
        return "fail", f"exit code {returncode}"
    lines = output.splitlines()
    if any(line.startswith(("FAIL", "%Error")) for line in lines):
        return "fail", "reported a failure"
    if f"PASS {name}" not in (line.strip() for line in lines):
        return "fail", f"no 'PASS {name}' line"
    return "pass", ""


def run_logged(command, log, cwd, timeout, env=None):
    # A time-out ends the whole process group, so that a simulator started by a script goes too.
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def build_test(test, root, work, jobs, coverage=False):
    """Build a verilator test into work/obj and return (status, detail), status None when built."""
    binary = root / work / "obj" / f"V{test['top']}"
    # Warnings do not stop a test build, but an elaboration $error or $fatal does.
    build = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
             "-Werror-USERERROR", "-Werror-USERFATAL",
             "--x-assign", "unique", "--x-initial", "unique", "-j", str(jobs),
             "--top-module", test["top"], "-f", test["file_list"],
             "-Mdir", str(work / "obj")]
    if coverage:
        build.append("--coverage-line")
    returncode = run_logged(build, root / work / "build.log", root, BUILD_TIMEOUT)
    if returncode is None:
        return "build-error", "build timed out"
    if returncode != 0 or not binary.exists():
        return "build-error", f"see {work / 'build.log'}"
    return None, ""


def run_test(test, root, jobs, coverage=None, run_timeout=RUN_TIMEOUT, built=False):
    """Return (status, detail), status being pass, fail, build-error or timeout.

    With coverage (a folder), the test is built with line and branch coverage in its own work
    folder and leaves its counts in coverage/<name>.dat.
    """
    name = test["name"]
    work = Path("build") / "coverage" / "test" / name if coverage else Path("build") / "test" / name
    (root / work).mkdir(parents=True, exist_ok=True)
    env = None
    data = None
    if coverage:
        data = Path(coverage).resolve() / f"{name}.dat"
        data.parent.mkdir(parents=True, exist_ok=True)
        if data.exists():
            data.unlink()

    if test["kind"] == "python":
        command = [sys.executable, test["top"], *test["args"]]
        if not built:
            run_timeout += SCRIPT_BUILD_TIMEOUT
        if data:
            env = dict(os.environ, CBD_COVERAGE_FILE=str(data))
    else:
        if not built:
            status, detail = build_test(test, root, work, jobs, coverage=bool(coverage))
            if status:
                return status, detail
        binary = root / work / "obj" / f"V{test['top']}"
        seeds = [arg for arg in test["args"] if arg.startswith("+verilator+seed+")]
        command = [str(binary), "+verilator+rand+reset+2", f"+name={name}", *test["args"]]
        if not seeds:
            command.insert(2, f"+verilator+seed+{DEFAULT_SEED}")
        if data:
            command.append(f"+verilator+coverage+file+{data}")

    log = work / "run.log"
    returncode = run_logged(command, root / log, root, run_timeout, env)
    if returncode is None:
        return "timeout", f"no finish within {run_timeout} s"
    status, detail = judge(name, returncode, (root / log).read_text(errors="replace"))
    return status, detail if status == "pass" else f"{detail}, see {log}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", dest="pattern", help="run only tests whose name matches this regex")
    parser.add_argument("--list", default="dv/tests.txt", help="test list")
    parser.add_argument("--root", default=".", help="tree to build and run in")
    parser.add_argument("--check", action="append", default=[], metavar="NAME=RC",
                        help="count another check (a make target's exit code) in the summary")
    parser.add_argument("-j", dest="workers", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", metavar="DIR",
                        help="build with line and branch coverage and leave the counts in DIR")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    tests = read_tests(root / args.list)
    if args.pattern:
        tests = [test for test in tests if re.search(args.pattern, test["name"])]
    if not tests:
        print(f"FAIL no test matches '{args.pattern}'")
        print("0 passed, 1 failed")
        return 1

    workers = max(1, min(args.workers, len(tests)))
    jobs = max(1, (os.cpu_count() or 1) // workers)
    passed = []
    failed = []
    known = []

    for check in args.check:
        name, _, returncode = check.partition("=")
        if returncode == "0":
            print(f"PASS {name}")
            passed.append(name)
        else:
            print(f"FAIL {name} (make {name} exited {returncode or '?'})")
            failed.append(name)

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_test, test, root, jobs, args.coverage): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            status, detail = future.result()
            if test["known"]:
                word = "KNOWN-PASSING" if status == "pass" else "KNOWN-FAILING"
                print(f"{word} {test['name']} {detail}".rstrip())
                known.append((test["name"], status))
            elif status == "pass":
                print(f"PASS {test['name']}")
                passed.append(test["name"])
            else:
                print(f"FAIL {test['name']} ({status}: {detail})")
                failed.append(test["name"])

    # A known test that passes is reported but not counted, so that someone drops its flag.
    if known:
        still = sum(1 for _, status in known if status != "pass")
        print(f"{still} known-failing, {len(known) - still} known now passing")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
