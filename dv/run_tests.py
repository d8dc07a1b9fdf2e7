#!/usr/bin/env python3
"""Build and run the tests listed in dv/tests.txt."""

import argparse
import collections
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

BUILD_TIMEOUT = 1800
RUN_TIMEOUT = 600
# A scenario script builds the top-level testbench inside its own run when it is out of date
SCRIPT_BUILD_TIMEOUT = 1800
# The large top-level testbench with coverage ran past 1800 s on a loaded machine, so a build
# ahead of the scenarios gets an hour. A hung build still fails.
TOP_BUILD_TIMEOUT = 3600
DEFAULT_SEED = 1
TOP_RUNNER = "dv/model/run_top.py"
KNOWN_FOLDER = Path("dv") / "tests" / "known"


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


def listed_differences(root, name):
    """The differences a known-failing test must show, one a line, or None without a list."""
    path = root / KNOWN_FOLDER / f"{name}.txt"
    if not path.exists():
        return None
    return [line.strip() for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]


def differences(name, output):
    """(count, lines) of a failing test: the lines under its 'FAIL <name> (N differences)' line,
    or else every line starting with FAIL, %Error or ERROR."""
    lines = output.splitlines()
    header = re.compile(rf"FAIL {re.escape(name)} \((\d+) differences\)")
    for position, line in enumerate(lines):
        match = header.fullmatch(line.strip())
        if match:
            shown = []
            for following in lines[position + 1:]:
                if not following.startswith("  "):
                    break
                shown.append(following.strip())
            return int(match.group(1)), shown
    found = [line.strip() for line in lines if line.startswith(("FAIL", "%Error", "ERROR"))]
    return len(found), found


def judge_known(root, name, status, output):
    """A known-failing test keeps its status "known" only while it fails exactly as listed.

    A new difference, a missing one or another figure in one makes it fail like any test.
    """
    if status == "pass":
        return status, ""
    listed = listed_differences(root, name)
    if listed is None:
        return "fail", f"no {KNOWN_FOLDER / name}.txt listing its expected differences"
    count, shown = differences(name, output)
    if count != len(shown):
        return "fail", (f"{count} differences of which {len(shown)} are shown, so they cannot be "
                        "compared with the listed ones")
    new = collections.Counter(shown) - collections.Counter(listed)
    missing = collections.Counter(listed) - collections.Counter(shown)
    if new or missing:
        parts = [f"new: {line}" for line in new.elements()]
        parts += [f"missing: {line}" for line in missing.elements()]
        return "fail", "fails otherwise than listed (" + "; ".join(parts[:4]) + \
            ("; ..." if len(parts) > 4 else "") + ")"
    return "known", f"fails as listed, {count} differences"


# Processor time of the processes run_logged waited for, per thread, so that a caller can charge
# a build or a run with what it used.
usage = threading.local()


def charged():
    """Seconds of processor time this thread's run_logged calls have used so far."""
    return getattr(usage, "seconds", 0.0)


def run_logged(command, log, cwd, timeout, env=None):
    # A time-out ends the whole process group, so that a simulator started by a script goes too.
    # We poll wait4 rather than call wait, because only wait4 gives the child's processor time.
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        deadline = time.monotonic() + timeout
        delay = 0.01
        while True:
            pid, status, resources = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                usage.seconds = charged() + resources.ru_utime + resources.ru_stime
                return process.returncode
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None
            time.sleep(delay)
            delay = min(0.5, delay * 2)


def list_sources(root, listing, seen=None):
    """Source files a Verilator file list names, nested lists included."""
    seen = set() if seen is None else seen
    path = root / listing
    if path in seen or not path.exists():
        return set()
    seen.add(path)
    words = []
    for line in path.read_text().splitlines():
        words += line.split("//", 1)[0].split()
    found = set()
    for position, word in enumerate(words):
        if word == "-f" and position + 1 < len(words):
            found |= list_sources(root, words[position + 1], seen)
        elif word.endswith((".sv", ".svh", ".v")) and not word.startswith(("-", "+")):
            found.add(root / word)
    return found


def scenario_build(root, name):
    """Return (build, frame_len_min) of a top-level scenario, or None when its case file has none."""
    case = root / "dv" / "tests" / "cases" / f"{name}.scn"
    if not case.exists():
        return None
    build, frame_len_min = None, None
    for line in case.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 2 and words[0] == "build":
            build = words[1]
        elif len(words) == 2 and words[0] == "frame_len_min":
            frame_len_min = int(words[1], 0)
    return (build, frame_len_min) if build else None


def build_scenario(root, build, frame_len_min, log, jobs, coverage=False):
    """Build the top-level testbench of one build ahead of its scenarios.

    Return (status, detail), status None when built. The scenario runner checks the binary again
    before every run and rebuilds it when it is older than its sources.
    """
    script = ("import sys; sys.path.insert(0, 'dv/model'); import run_top; "
              f"run_top.BUILD_TIMEOUT = {TOP_BUILD_TIMEOUT}; "
              f"problem = run_top.build('prebuild', '{build}', {frame_len_min!r}); "
              "print(problem or 'built'); sys.exit(1 if problem else 0)")
    env = dict(os.environ, CBD_BUILD_JOBS=str(jobs))
    env.pop("CBD_COVERAGE_FILE", None)
    if coverage:
        # The runner only looks at whether the variable is set when it builds.
        env["CBD_COVERAGE_FILE"] = str(log.with_suffix(".dat"))
    log.parent.mkdir(parents=True, exist_ok=True)
    returncode = run_logged([sys.executable, "-c", script], log, root, TOP_BUILD_TIMEOUT + 60, env)
    if returncode is None:
        return "build-error", "build timed out"
    if returncode != 0:
        lines = log.read_text(errors="replace").strip().splitlines()
        return "build-error", lines[-1] if lines else f"see {log}"
    return None, ""


def build_test(test, root, work, jobs, coverage=False):
    """Build a verilator test into work/obj and return (status, detail), status None when built."""
    binary = root / work / "obj" / f"V{test['top']}"
    (root / work).mkdir(parents=True, exist_ok=True)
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


def work_folder(test, coverage):
    base = Path("build") / "coverage" / "test" if coverage else Path("build") / "test"
    return base / test["name"]


def run_test(test, root, jobs, coverage=None, run_timeout=RUN_TIMEOUT, built=False, model=None):
    """Return (status, detail), status being pass, fail, build-error or timeout.

    With coverage (a folder), the test is built with line and branch coverage in its own work
    folder and leaves its counts in coverage/<name>.dat. A built verilator test runs the binary
    in model, a work folder, which is its own unless it shares the model of another test.
    """
    name = test["name"]
    work = work_folder(test, coverage)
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
        binary = root / (model or work) / "obj" / f"V{test['top']}"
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
    output = (root / log).read_text(errors="replace")
    status, detail = judge(name, returncode, output)
    if test["known"]:
        status, detail = judge_known(root, name, status, output)
    return status, detail if status == "pass" else f"{detail}, see {log}"


def plan_models(tests, root, coverage):
    """Group the tests by the model they run on, largest build first.

    Verilator tests with the same top and file list differ only in their plusargs, so they share
    one build in the work folder of the first of them. Top-level scenarios share the testbench of
    their build.
    """
    models = {}
    for test in tests:
        if test["kind"] == "verilator":
            key = ("verilator", test["top"], test["file_list"])
            size = sum(path.stat().st_size for path in list_sources(root, test["file_list"]))
            models.setdefault(key, dict(kind="verilator", owner=test, tests=[], rank=(2, -size),
                                        work=work_folder(test, coverage)))
        elif test["top"] == TOP_RUNNER and test["args"] and scenario_build(root, test["args"][0]):
            build, frame_len_min = scenario_build(root, test["args"][0])
            key = ("scenario", build, frame_len_min)
            # The large testbench takes longest to build, so it starts first.
            rank = (0 if build == "large" else 1, 0)
            models.setdefault(key, dict(kind="scenario", build=build, frame_len_min=frame_len_min,
                                        tests=[], rank=rank))
        else:
            continue
        models[key]["tests"].append(test)
    return sorted(models.values(), key=lambda model: model["rank"])


def build_model(model, root, jobs, coverage):
    if model["kind"] == "verilator":
        return build_test(model["owner"], root, model["work"], jobs, coverage=bool(coverage))
    folder = Path("build") / "coverage" / "test" if coverage else Path("build") / "test"
    suffix = "" if model["frame_len_min"] is None else f"_{model['frame_len_min']}"
    log = root / folder / f"top_{model['build']}{suffix}_build.log"
    return build_scenario(root, model["build"], model["frame_len_min"], log, os.cpu_count() or 1,
                          coverage=bool(coverage))


def model_label(model):
    if model["kind"] == "verilator":
        return f"{model['owner']['top']} of {model['owner']['file_list']}"
    suffix = "" if model["frame_len_min"] is None else f" with FRAME_LEN_MIN {model['frame_len_min']}"
    return f"top-level testbench of the {model['build']} build{suffix}"


def timed(function, *args, **keywords):
    """Call function and return its (status, detail) with the wall and processor seconds it took.

    An exception in the runner counts as a failure of the test rather than ending the run.
    """
    started = time.monotonic()
    processor = charged()
    try:
        status, detail = function(*args, **keywords)
    except Exception as error:  # noqa: BLE001
        status, detail = "fail", f"runner error {type(error).__name__}: {error}"
    return status, detail, time.monotonic() - started, charged() - processor


def run_all(tests, root, workers, jobs, coverage, report, built):
    """Build every model once, then run each test as soon as its model is built."""
    pending = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        modelled = set()
        for model in plan_models(tests, root, coverage):
            future = pool.submit(timed, build_model, model, root, jobs, coverage)
            pending[future] = ("build", model)
            modelled.update(id(test) for test in model["tests"])
        for test in tests:
            if id(test) not in modelled:
                future = pool.submit(timed, run_test, test, root, jobs, coverage)
                pending[future] = ("run", test)

        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                step, item = pending.pop(future)
                status, detail, seconds, processor = future.result()
                if step == "run":
                    report(item, status, detail, seconds, processor)
                    continue
                built(item, status, detail, seconds, processor)
                for test in item["tests"]:
                    if status:
                        report(test, status, detail, 0.0, 0.0)
                    elif item["kind"] == "verilator":
                        future = pool.submit(timed, run_test, test, root, jobs, coverage,
                                             built=True, model=item["work"])
                        pending[future] = ("run", test)
                    else:
                        future = pool.submit(timed, run_test, test, root, jobs, coverage)
                        pending[future] = ("run", test)


def read_results(path):
    """Outcomes of an earlier run written with --results: {name: (status, seconds, detail)}."""
    results = {}
    for line in Path(path).read_text().splitlines():
        if line and not line.startswith("#"):
            name, status, seconds, _, detail = line.split("\t", 4)
            results[name] = (status, float(seconds), detail)
    return results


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
    parser.add_argument("--results", metavar="FILE", help="write every outcome to FILE")
    parser.add_argument("--replay", metavar="FILE",
                        help="count the outcomes a run with --results left in FILE, run nothing")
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
    outcomes = []

    for check in args.check:
        name, _, returncode = check.partition("=")
        if returncode == "0":
            print(f"PASS {name}")
            passed.append(name)
        else:
            print(f"FAIL {name} (make {name} exited {returncode or '?'})")
            failed.append(name)

    def report(test, status, detail, seconds, processor):
        outcomes.append((test["name"], status, seconds, processor, detail))
        if test["known"] and status in ("pass", "known"):
            word = "KNOWN-PASSING" if status == "pass" else "KNOWN-FAILING"
            print(f"{word} {test['name']} {detail}".rstrip(), flush=True)
            known.append((test["name"], status))
        elif status == "pass":
            print(f"PASS {test['name']}", flush=True)
            passed.append(test["name"])
        else:
            print(f"FAIL {test['name']} ({status}: {detail})", flush=True)
            failed.append(test["name"])

    # Builds go into the outcomes under their own names, which no test can take.
    def built(model, status, detail, seconds, processor):
        label = model_label(model)
        outcomes.append((f"build {label}", status or "built", seconds, processor, detail))
        print(f"{'built' if not status else 'not built'} {label} in {seconds:.0f} s, "
              f"{processor:.0f} s cpu", flush=True)

    if args.replay:
        # A test the earlier run left no outcome for fails, and so does a missing file.
        try:
            results = read_results(args.replay)
        except (OSError, ValueError) as error:
            print(f"FAIL cannot read the outcomes in {args.replay}: {error}")
            results = {}
        print(f"outcomes of the run that wrote {args.replay}")
        for test in tests:
            status, seconds, detail = results.get(
                test["name"], ("fail", 0.0, f"no outcome in {args.replay}"))
            report(test, status, detail, seconds, 0.0)
    else:
        run_all(tests, root, workers, jobs, args.coverage, report, built)

    if args.results:
        lines = [f"{name}\t{status}\t{seconds:.1f}\t{processor:.1f}\t{detail}"
                 for name, status, seconds, processor, detail in sorted(outcomes)]
        Path(args.results).parent.mkdir(parents=True, exist_ok=True)
        Path(args.results).write_text("# test or build\tstatus\tseconds\tcpu seconds\tdetail\n"
                                      + "\n".join(lines) + "\n")
    if outcomes and not args.replay:
        builds = sum(outcome[3] for outcome in outcomes if outcome[0].startswith("build "))
        runs = sum(outcome[3] for outcome in outcomes if not outcome[0].startswith("build "))
        print(f"processor time {builds:.0f} s in builds, {runs:.0f} s in runs")

    # A known test that passes is reported but not counted, so that someone drops its flag.
    if known:
        still = sum(1 for _, status in known if status != "pass")
        print(f"{still} known-failing, {len(known) - still} known now passing")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
