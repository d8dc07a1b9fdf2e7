#!/usr/bin/env python3
"""Generate, build, simulate and check one top-level scenario."""

import argparse
import fcntl
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
import check  # noqa: E402
import cbd_model  # noqa: E402
import gen_stim  # noqa: E402

WORK = ROOT / "build" / "top"
BUILD_TIMEOUT = 1800
RUN_TIMEOUT = 600
SEED = 1
FRAME_LEN_MIN = 20000

# The test runner sets CBD_COVERAGE_FILE for a coverage run, and the testbench is then built with
# coverage in its own folder. The mutant runner sets CBD_BUILD_JOBS.
COVERAGE_FILE = os.environ.get("CBD_COVERAGE_FILE")
BUILD_JOBS = os.environ.get("CBD_BUILD_JOBS", str(os.cpu_count() or 1))


def file_list(build):
    return ROOT / "dv" / "top" / f"tb_cbd_top_{build}.f"


def sources(listing, seen=None):
    """Every file a Verilator file list pulls in, nested lists and include folders too."""
    seen = set() if seen is None else seen
    listing = Path(listing)
    if listing in seen:
        return seen
    seen.add(listing)
    words = []
    for line in listing.read_text().splitlines():
        words += line.split("//", 1)[0].split()
    for position, word in enumerate(words):
        if word == "-f" and position + 1 < len(words):
            sources(ROOT / words[position + 1], seen)
        elif word.startswith("+incdir+"):
            folder = ROOT / word[len("+incdir+"):]
            seen.update(path for path in folder.glob("*") if path.is_file())
        elif word.endswith((".sv", ".svh", ".v", ".vlt")) and not word.startswith(("-", "+")):
            seen.add(ROOT / word)
    return seen


def build_folder(build_kind, frame_len_min):
    name = build_kind if frame_len_min == FRAME_LEN_MIN else f"{build_kind}_{frame_len_min}"
    return WORK / (f"{name}_coverage" if COVERAGE_FILE else name)


def build(name, build_kind, frame_len_min=None):
    """Build the testbench for one build once, guarded against parallel test runs."""
    frame_len_min = FRAME_LEN_MIN if frame_len_min is None else frame_len_min
    listing = file_list(build_kind)
    if not listing.exists():
        return f"testbench file list {listing.relative_to(ROOT)} is missing"
    folder = build_folder(build_kind, frame_len_min)
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / "obj" / "Vtb"
    with open(folder / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        inputs = sources(listing)
        missing = [path for path in inputs if not path.exists()]
        if missing:
            return f"{missing[0].relative_to(ROOT)} is missing"
        newest = max(path.stat().st_mtime for path in inputs)
        if binary.exists() and binary.stat().st_mtime >= newest:
            return None
        command = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
                   "--x-assign", "unique", "--x-initial", "unique", "-j", BUILD_JOBS,
                   "--top-module", "tb", "-f", str(listing.relative_to(ROOT)),
                   "-Mdir", str((folder / "obj").relative_to(ROOT)), "-o", "Vtb"]
        if frame_len_min != FRAME_LEN_MIN:
            command.insert(-4, f"-GFRAME_LEN_MIN={frame_len_min}")
        if COVERAGE_FILE:
            command.append("--coverage-line")
        log = folder / "build.log"
        with open(log, "w") as handle:
            try:
                result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=BUILD_TIMEOUT)
            except subprocess.TimeoutExpired:
                return "testbench build timed out"
        if result.returncode != 0 or not binary.exists():
            return f"testbench build failed, see {log.relative_to(ROOT)}"
    return None


def simulate(name, folder, stim, out, sent, timeout=RUN_TIMEOUT):
    binary = folder / "obj" / "Vtb"
    log = WORK / f"{name}.log"
    command = [str(binary), f"+verilator+seed+{SEED}", "+verilator+rand+reset+2",
               f"+stim={stim.relative_to(ROOT)}", f"+out={out.relative_to(ROOT)}",
               f"+sent={sent.relative_to(ROOT)}", f"+name={name}"]
    if COVERAGE_FILE:
        command.append(f"+verilator+coverage+file+{COVERAGE_FILE}")
    started = time.monotonic()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"simulation passed {timeout} s", []
    lines = log.read_text(errors="replace").splitlines()
    print(f"  simulation {time.monotonic() - started:.1f} s, log {log.relative_to(ROOT)}")
    for line in lines:
        if line.startswith(("tb: decision latency", "tb: latency of")):
            print(f"  {line}")
    failed = [line for line in lines if line.startswith(("FAIL", "%Error"))]
    if result.returncode != 0:
        return f"testbench exited {result.returncode}", failed or lines[-5:]
    if failed:
        return "testbench reported a failure", failed
    if f"PASS {name}" not in (line.strip() for line in lines):
        return f"testbench printed no 'PASS {name}'", lines[-5:]
    return None, []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="scenario name in dv/tests/cases")
    parser.add_argument("--no-sim", action="store_true",
                        help="reuse build/top/<name>.out from an earlier run")
    args = parser.parse_args()
    name = args.name
    WORK.mkdir(parents=True, exist_ok=True)
    stim_path = WORK / f"{name}.stim"
    out_path = WORK / f"{name}.out"
    sent_path = WORK / f"{name}.sent.stim"

    try:
        text = gen_stim.generate(name)
    except gen_stim.ScenarioError as error:
        print(f"FAIL {name} {error}")
        return 1
    stim_path.write_text(text)
    build_kind = next((line.split()[1] for line in text.splitlines()
                       if line.startswith("build ")), None)
    if build_kind not in cbd_model.BUILDS:
        print(f"FAIL {name} stimulus has no known build")
        return 1
    frame_len_min = FRAME_LEN_MIN
    timeout = RUN_TIMEOUT
    for line in text.splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "frame_len_min":
            frame_len_min = int(words[1], 0)
        if len(words) == 3 and words[:2] == ["#@", "timeout"]:
            timeout = max(timeout, int(words[2], 0))

    # A testbench that reports a failure has still written its results, so the checker runs too
    # and every difference is listed together
    differences = []
    if not args.no_sim:
        problem = build(name, build_kind, frame_len_min)
        if problem:
            print(f"FAIL {name} {problem}")
            return 1
        for path in (out_path, sent_path):
            if path.exists():
                path.unlink()
        problem, lines = simulate(name, build_folder(build_kind, frame_len_min), stim_path,
                                  out_path, sent_path, timeout)
        finished = problem == "testbench reported a failure" and out_path.exists() and \
            sent_path.exists()
        if problem and not finished:
            for line in lines:
                print(f"  tb: {line}")
            print(f"FAIL {name} {problem}")
            return 1
        differences += [f"testbench: {line}" for line in lines]
    for path in (out_path, sent_path):
        if not path.exists():
            print(f"FAIL {name} no {path.relative_to(ROOT)}")
            return 1

    # The model reads the words as the block took them, which the testbench wrote
    try:
        stim = cbd_model.Stimulus(sent_path.read_text(), name)
    except ValueError as error:
        print(f"FAIL {name} {error}")
        return 1
    checker = check.Checker(stim, check.Observed(out_path.read_text()))
    passed = checker.run()
    for line in checker.info:
        print(f"  {line}")
    if passed and not differences:
        print(f"PASS {name}")
        return 0
    differences += checker.failures
    print(f"FAIL {name} ({len(differences)} differences)")
    for line in differences[:check.SHOWN]:
        print(f"  {line}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
