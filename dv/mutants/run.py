#!/usr/bin/env python3
"""Apply each mutant in the table to a copy of the tree and run its test against it."""

import argparse
import concurrent.futures
import os
import shutil
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

import prove  # noqa: E402

COPIED = ["rtl", "dv", "syn", "formal"]
TOP_RUNNER = "dv/model/run_top.py"
OUTCOMES = ["killed", "survived", "known", "waived", "equivalent", "timeout", "build-error", "gone",
            "not-run"]
TABLE_SIZE = 30
WAIVED_MAX = 2

# A mutant that runs this much longer than its test on the unchanged tree is stopped. That is
# no kill, so every testbench carries a cycle watchdog of its own.
TIME_FACTOR = 4
TIME_FLOOR = 120


def read_rows(path):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if line and not line.startswith("#") and not line.startswith("id\t"):
            fields = line.split("\t")
            if len(fields) != 7 or not fields[2].isdigit():
                sys.exit(f"{path}:{number}: expected id, file, line, old, new, test and unit")
            mutant_id, file, number_text, old, new, test, unit = fields
            rows.append(dict(id=mutant_id, file=file, line=int(number_text), old=old, new=new,
                             test=test, unit=unit))
    return rows


def read_retired(path):
    """Rows taken out of the table, by id, with the reason."""
    retired = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            if line and not line.startswith("#"):
                mutant_id, reason = line.split("\t", 1)
                retired[mutant_id] = reason
    return retired


def read_waivers(path):
    """Survivors that are waived or proved equivalent: {id: (kind, reason)}."""
    waivers = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or fields[1] not in ("waived", "equivalent", "known") or not fields[2].strip():
            sys.exit(f"{path}:{number}: expected id, waived, equivalent or known, and the reason")
        waivers[fields[0]] = (fields[1], fields[2].strip())
    return waivers


def enabled_units(path):
    units = set()
    for line in Path(path).read_text().splitlines():
        words = line.split("#")[0].split()
        if words and words[1] == "on":
            units.add(words[0])
    return units


def copy_tree(source, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        if (source / name).exists():
            shutil.copytree(source / name, target / name,
                            ignore=shutil.ignore_patterns("__pycache__", "build"))


def find_line(lines, row):
    """Return the index of the line holding the old text nearest the recorded line, or None."""
    places = [index for index, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if not places:
        return None
    return min(places, key=lambda index: (abs(index + 1 - row["line"]), index))


def build(test, root, jobs):
    """Build the test in the copy. Return (status, detail), status None when built."""
    if test["kind"] == "verilator":
        work = Path("build") / "test" / test["name"]
        (root / work).mkdir(parents=True, exist_ok=True)
        return run_tests.build_test(test, root, work, jobs)
    if test["top"] != TOP_RUNNER or not run_tests.scenario_build(root, test["args"][0]):
        return None, ""
    # The scenario runner builds the top-level testbench only when it is older than its sources,
    # so we build it here first to tell a build error from a failing run.
    name = test["args"][0]
    build_kind, frame_len_min = run_tests.scenario_build(root, name)
    return run_tests.build_scenario(root, build_kind, frame_len_min,
                                    root / "build" / f"{name}_build.log", jobs)


def run_in(test, root, jobs, timeout):
    status, detail = build(test, root, jobs)
    if status:
        return status, detail, 0.0
    started = time.monotonic()
    status, detail = run_tests.run_test(test, root, jobs, run_timeout=timeout, built=True)
    return status, detail, time.monotonic() - started


def run_mutant(row, tests, timeouts, source, work, jobs, waiver, proofs):
    """Run the row and settle a listed survivor. A proof runs here, alongside the other rows."""
    started = time.monotonic()
    processor = run_tests.charged()
    outcome, detail = mutate_and_run(row, tests, timeouts, source, work, jobs)
    if outcome == "survived" and waiver:
        kind, reason = waiver
        if kind in ("waived", "known"):
            outcome, detail = kind, reason
        else:
            proved, detail = prove.prove(row, proofs, work)
            if proved:
                outcome = kind
    return outcome, detail, time.monotonic() - started, run_tests.charged() - processor


def mutate_and_run(row, tests, timeouts, source, work, jobs):
    copy = work / row["id"]
    copy_tree(source, copy)
    path = copy / row["file"]
    if not path.exists():
        return "gone", f"{row['file']} no longer exists"
    lines = path.read_text().split("\n")
    index = find_line(lines, row)
    if index is None:
        return "gone", f"'{row['old']}' is no longer in {row['file']}"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    moved = f"now line {index + 1}, " if index + 1 != row["line"] else ""

    # The tests of a row run in turn until one fails
    outcome, detail = "survived", ""
    for test, timeout in zip(tests, timeouts):
        status, detail, _ = run_in(test, copy, jobs, timeout)
        detail = f"{test['name']} " + detail.replace("see ", f"see {os.path.relpath(copy)}/")
        if status == "build-error":
            outcome = status
            break
        if status == "timeout":
            outcome = status
        elif status != "pass":
            outcome = "killed"
            break
    for objects in (copy / "build").glob("**/obj"):
        shutil.rmtree(objects, ignore_errors=True)
    return outcome, (moved + detail).rstrip(", ") if outcome != "survived" else moved.rstrip(", ")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--retired", default="dv/mutants/retired.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--units", default="dv/mutants/units.txt")
    parser.add_argument("--proofs", default="dv/mutants/proofs.tsv")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("-j", dest="workers", type=int, default=os.cpu_count() or 1,
                        help="mutants at a time")
    parser.add_argument("--build-jobs", type=int, help="compile jobs of each build")
    parser.add_argument("--all-units", action="store_true", help="ignore the unit switches")
    parser.add_argument("--baseline", metavar="FILE",
                        help="take the unchanged runs from the outcomes a test run left in FILE")
    parser.add_argument("ids", nargs="*", help="run only these mutants")
    args = parser.parse_args()

    source = Path(".").resolve()
    work = Path(args.work).resolve()
    tests = {test["name"]: test for test in run_tests.read_tests(args.tests)}
    retired = read_retired(args.retired)
    waivers = read_waivers(args.waivers)
    proofs = prove.read_proofs(args.proofs)
    rows = [row for row in read_rows(args.table) if row["id"] not in retired]
    problems = []
    if not args.ids and len(rows) != TABLE_SIZE:
        problems.append(f"the table holds {len(rows)} live rows, not {TABLE_SIZE}")
    waived = [mutant_id for mutant_id, (kind, _) in waivers.items() if kind == "waived"]
    if len(waived) > WAIVED_MAX:
        problems.append(f"{len(waived)} mutants waived, at most {WAIVED_MAX} may be")
    skipped = []
    if not args.all_units:
        units = enabled_units(args.units)
        skipped = [row for row in rows if row["unit"] not in units]
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"FAIL no mutant selected from {args.table}")
        return 1
    for row in rows:
        row["tests"] = row["test"].split(",")
    unknown = sorted({name for row in rows for name in row["tests"]} - tests.keys())
    if unknown:
        print(f"FAIL tests not in {args.tests}: {', '.join(unknown)}")
        return 1
    for row in skipped:
        print(f"{'not-run':<11} {row['id']} unit {row['unit']} is switched off")

    workers = max(1, min(args.workers, len(rows)))
    jobs = args.build_jobs or max(1, (os.cpu_count() or 1) // workers)

    # Every test must pass on the unchanged tree, or a kill means nothing. Its run time sets the
    # time-out of its mutants.
    names = sorted({name for row in rows for name in row["tests"]})
    timeouts = {}

    def settle_baseline(name, status, detail, seconds, where=""):
        if status == "pass":
            timeouts[name] = max(TIME_FLOOR, TIME_FACTOR * seconds)
            print(f"baseline    {name} passes in {seconds:.0f} s{where}")
        else:
            print(f"FAIL baseline {name} ({status}: {detail})")

    if args.baseline:
        # A test run of the same tree stands in for the unchanged copy. It must hold every test.
        try:
            results = run_tests.read_results(args.baseline)
        except (OSError, ValueError) as error:
            print(f"FAIL cannot read the unchanged runs in {args.baseline}: {error}")
            results = {}
        for name in names:
            status, seconds, detail = results.get(name, ("fail", 0.0, f"not in {args.baseline}"))
            settle_baseline(name, status, detail, seconds, f" in {args.baseline}")
    else:
        baseline = work / "baseline"
        copy_tree(source, baseline)
        with concurrent.futures.ThreadPoolExecutor(max_workers=min(workers, len(names))) as pool:
            futures = {pool.submit(run_in, tests[name], baseline, jobs, run_tests.RUN_TIMEOUT): name
                       for name in names}
            for future in concurrent.futures.as_completed(futures):
                settle_baseline(futures[future], *future.result())

    counts = dict.fromkeys(OUTCOMES, 0)
    counts["not-run"] = len(skipped)
    runnable = [row for row in rows if all(name in timeouts for name in row["tests"])]
    for row in rows:
        if row not in runnable:
            counts["not-run"] += 1
            print(f"{'not-run':<11} {row['id']} {row['file']} {row['test']} fails unchanged")

    # Rows with a proof behind them go first, because the proof runs after the test, and top-level
    # scenarios go next since they build longest.
    runnable.sort(key=lambda row: (waivers.get(row["id"], ("",))[0] != "equivalent",
                                   all(tests[name]["kind"] != "python" for name in row["tests"])))
    total_processor = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_mutant, row, [tests[name] for name in row["tests"]],
                               [timeouts[name] for name in row["tests"]], source, work, jobs,
                               waivers.get(row["id"]), proofs): row
                   for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, detail, seconds, processor = future.result()
            counts[outcome] += 1
            total_processor += processor
            print(f"{outcome:<11} {row['id']} {row['file']}:{row['line']} {row['test']} "
                  f"({seconds:.0f} s, {processor:.0f} s cpu) {detail}".rstrip(), flush=True)

    stale = [mutant_id for mutant_id in waivers if mutant_id not in {row["id"] for row in rows}]
    if stale and not args.ids:
        problems.append(f"waivers for rows not in the table: {', '.join(stale)}")
    print(", ".join(f"{count} {outcome}" for outcome, count in counts.items()))
    print(f"processor time {total_processor:.0f} s in the mutant rows")
    for problem in problems:
        print(f"FAIL mutants: {problem}")
    # A known survivor is reported and listed as a known issue, but does not fail the run, like a
    # known-failing test.
    settled = counts["killed"] + counts["waived"] + counts["equivalent"] + counts["known"]
    return 0 if settled == len(rows) and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
