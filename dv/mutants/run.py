#!/usr/bin/env python3
"""Apply each mutant in the table to a copy of the tree and run its test against it."""

import argparse
import concurrent.futures
import os
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

COPIED = ["rtl", "dv", "syn"]


def read_rows(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            mutant_id, file, number, old, new, test, unit = line.split("\t")
            rows.append(dict(id=mutant_id, file=file, line=int(number), old=old, new=new,
                             test=test, unit=unit))
    return rows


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
                            ignore=shutil.ignore_patterns("__pycache__"))


def run_mutant(row, tests, source, work, jobs):
    copy = work / row["id"]
    copy_tree(source, copy)
    path = copy / row["file"]
    lines = path.read_text().split("\n")
    if row["line"] > len(lines) or row["old"] not in lines[row["line"] - 1]:
        return "stale", f"'{row['old']}' is not on line {row['line']}"
    lines[row["line"] - 1] = lines[row["line"] - 1].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))

    status, detail = run_tests.run_test(tests[row["test"]], copy, jobs)
    detail = detail.replace("see ", f"see {os.path.relpath(copy)}/")
    if status == "build-error":
        return "build-error", detail
    if status == "pass":
        return "survived", ""
    return "killed", f"{status}: {detail}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/units.txt")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--all-units", action="store_true", help="ignore the unit switches")
    parser.add_argument("ids", nargs="*", help="run only these mutants")
    args = parser.parse_args()

    source = Path(".").resolve()
    work = Path(args.work).resolve()
    tests = {test["name"]: test for test in run_tests.read_tests(args.tests)}
    rows = read_rows(args.table)
    if not args.all_units:
        units = enabled_units(args.units)
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"FAIL no mutant selected from {args.table}")
        return 1
    unknown = sorted({row["test"] for row in rows} - tests.keys())
    if unknown:
        print(f"FAIL tests not in {args.tests}: {', '.join(unknown)}")
        return 1

    workers = min(len(rows), os.cpu_count() or 1)
    jobs = max(1, (os.cpu_count() or 1) // workers)

    # Every test must pass on the unchanged tree, or a kill means nothing.
    baseline = work / "baseline"
    copy_tree(source, baseline)
    for name in sorted({row["test"] for row in rows}):
        status, detail = run_tests.run_test(tests[name], baseline, os.cpu_count() or 1)
        if status != "pass":
            print(f"FAIL baseline {name} ({status}: {detail})")
            return 1

    counts = dict.fromkeys(["killed", "survived", "stale", "build-error"], 0)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_mutant, row, tests, source, work, jobs): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, detail = future.result()
            counts[outcome] += 1
            print(f"{outcome:<11} {row['id']} {row['file']}:{row['line']} {row['test']} "
                  f"{detail}".rstrip())

    print(", ".join(f"{count} {outcome}" for outcome, count in counts.items()))
    return 0 if counts["killed"] == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
