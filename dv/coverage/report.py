#!/usr/bin/env python3
"""Merge the coverage counts of a coverage run and report them per build and RTL file."""

import argparse
import fnmatch
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

BUILDS = ["large", "small"]
TARGET = 90.0
TOP_RUNNER = "dv/model/run_top.py"
BUILD_PARAMETERS = ("NUM_LINKS", "WINDOW_DEPTH", "DELAY_DEPTH")
POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
COVER_LINE = re.compile(r"^\s*cover (?P<counter>\w+): (?P<total>\d+)$")


class ReportError(Exception):
    pass


# File lists
def list_words(listing, seen=None):
    """Every word of a Verilator file list, nested lists expanded."""
    seen = set() if seen is None else seen
    if listing in seen:
        return []
    seen.add(listing)
    words = []
    for line in (ROOT / listing).read_text().splitlines():
        for word in line.split("//", 1)[0].split():
            words.append(word)
    expanded = []
    for position, word in enumerate(words):
        if word == "-f":
            continue
        if position and words[position - 1] == "-f":
            expanded += list_words(word, seen)
        else:
            expanded.append(word)
    return expanded


def build_settings(listing):
    """The sizes and defines a file list sets."""
    values = {}
    for word in list_words(listing):
        match = re.match(r"-G(\w+)=(\S+)$", word)
        if match and match.group(1) in BUILD_PARAMETERS:
            values[match.group(1)] = match.group(2)
        if word.startswith("+define+"):
            values[word] = True
    return values


def rtl_files(build):
    return sorted({word for word in list_words(f"rtl/cbd_{build}.f") if word.endswith(".sv")})


def test_builds(test):
    """Builds a test counts toward. A unit testbench set to one build's sizes counts toward that
    build only, one with a define that no build has toward none, and any other toward both."""
    if test["kind"] == "python":
        scenario = ROOT / "dv" / "tests" / "cases" / f"{test['args'][0]}.scn"
        for line in scenario.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words[:1] == ["build"]:
                return [words[1]]
        return ["small"]
    settings = build_settings(test["file_list"])
    defines = {name for name in settings if name.startswith("+define+")}
    if any(defines - set(build_settings(f"rtl/cbd_{build}.f")) for build in BUILDS):
        return []
    if settings:
        matching = [build for build in BUILDS if build_settings(f"rtl/cbd_{build}.f") == settings]
        if matching:
            return matching
    return list(BUILDS)


# Counts
def parse_points(path):
    """Return {(file, line, column, type, name): count} of the line and branch points, summed over
    instances, and the source lines each point stands for. Testbench covergroups are skipped."""
    counts = defaultdict(int)
    spans = defaultdict(set)
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = {}
        for item in match.group("key").split("\x01"):
            if not item:
                continue
            name, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: cannot parse field '{item}'")
            fields[name] = value
        if fields.get("t") not in ("line", "branch"):
            if "t" not in fields:
                raise ReportError(f"{path}:{number}: point without a type")
            continue
        try:
            key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
        except (KeyError, ValueError) as error:
            raise ReportError(f"{path}:{number}: point without {error}") from None
        counts[key] += int(match.group("count"))
        for part in fields.get("S", "").split(","):
            if not part:
                continue
            first, _, last = part.partition("-")
            if not first.isdigit() or not (last or first).isdigit():
                raise ReportError(f"{path}:{number}: cannot parse line span '{fields['S']}'")
            spans[key].update(range(int(first), int(last or first) + 1))
    return counts, spans


# Exclusions
def read_exclusions(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        columns = line.split("\t")
        columns = [column for column in columns if column != ""]
        if len(columns) != 4 or not columns[3].strip():
            raise ReportError(f"{path}:{number}: expected file, kind, text and reason, "
                              "separated by tabs")
        pattern, kind, text, reason = (column.strip() for column in columns)
        rows.append(dict(number=number, pattern=pattern, kind=kind, text=text, reason=reason))
    return rows


def excluded_places(rows, files, path):
    """Return {file: set of lines} excluded from line coverage, and {file: {line: names or None}}
    of branch points excluded, None meaning every point of the line."""
    lines = defaultdict(set)
    branches = defaultdict(lambda: defaultdict(set))
    for row in rows:
        matched = 0
        for file in files:
            if not fnmatch.fnmatch(file, row["pattern"]):
                continue
            source = (ROOT / file).read_text().splitlines()
            if row["kind"] == "region":
                depth = 0
                for number, text in enumerate(source, 1):
                    stripped = text.strip()
                    if depth == 0:
                        if not stripped.startswith(row["text"]):
                            continue
                        depth = 1
                        matched += 1
                    elif stripped.startswith(("`ifdef", "`ifndef")):
                        depth += 1
                    elif stripped.startswith("`endif"):
                        depth -= 1
                    lines[file].add(number)
                    branches[file][number] = None
                continue
            for number, text in enumerate(source, 1):
                if row["text"] not in text.strip():
                    continue
                matched += 1
                if row["kind"] == "line":
                    lines[file].add(number)
                    branches[file][number] = None
                elif branches[file].get(number, set()) is not None:
                    branches[file][number] = (branches[file].get(number) or set()) | set(
                        row["kind"].split(","))
        if not matched:
            raise ReportError(f"{path}:{row['number']}: '{row['text']}' matches no line of "
                              f"{row['pattern']}")
    return lines, branches


def is_excluded(branches, file, line, name):
    names = branches.get(file, {}).get(line, set())
    return names is None or name in names


# Report
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    if not total:
        return f"{'-':>15}"
    return f"{hit:>6}/{total:<6} {percent(hit, total):5.1f}%"


def measure(counts, spans, files, excluded_lines, excluded_branches):
    """Return {file: (lines hit, lines, branches hit, branches)} and the missed places."""
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    wanted = set(files)
    for key, count in counts.items():
        file, line, column, kind, name = key
        if file not in wanted:
            continue
        if kind == "branch" and not is_excluded(excluded_branches, file, line, name):
            place = (line, column, name)
            branch_hits[file][place] = branch_hits[file].get(place, 0) + count
        if kind in ("line", "branch"):
            for number in spans.get(key, ()):
                if number not in excluded_lines.get(file, set()):
                    line_hits[file][number] = line_hits[file].get(number, 0) + count
    results = {}
    missed = []
    for file in files:
        lines = line_hits.get(file, {})
        branches = branch_hits.get(file, {})
        results[file] = (sum(1 for count in lines.values() if count), len(lines),
                         sum(1 for count in branches.values() if count), len(branches))
        missed += [f"{file}:{number} line" for number, count in sorted(lines.items()) if not count]
        missed += [f"{file}:{line} {name} (column {column})"
                   for (line, column, name), count in sorted(branches.items()) if not count]
    return results, missed


def doc_cover_points(path):
    """Read the counter and scenario table under the Cover points heading."""
    text = path.read_text().splitlines()
    try:
        start = text.index("Cover points")
    except ValueError:
        raise ReportError(f"{path}: no Cover points section") from None
    rows = []
    cells = []
    for line in text[start + 2:]:
        if line and not line.startswith((" ", "\t")) and cells:
            break
        stripped = line.strip()
        if stripped.startswith("* - "):
            cells = [stripped[4:]]
            rows.append(cells)
        elif stripped.startswith("- ") and cells:
            cells.append(stripped[2:])
        elif stripped and cells and not stripped.startswith(":"):
            cells[-1] += " " + stripped
    points = []
    for cells in rows[1:]:
        if len(cells) != 2:
            raise ReportError(f"{path}: cover point row '{' | '.join(cells)}' has not two cells")
        counters = re.findall(r"``(\w+)``", cells[0])
        scenarios = re.findall(r"``(\w+)``", cells[1])
        if len(counters) != 1 or not scenarios:
            raise ReportError(f"{path}: cover point row '{' | '.join(cells)}' needs one counter "
                              "and at least one scenario")
        points += [(counters[0], scenario) for scenario in scenarios]
    if not points:
        raise ReportError(f"{path}: the Cover points table is empty")
    return points


def cover_results(points, tests, logs):
    """Return the report lines and how many points were missed by tests that count."""
    lines = []
    missed = 0
    for counter, scenario in points:
        test = tests.get(scenario)
        case = ROOT / "dv" / "tests" / "cases" / f"{scenario}.scn"
        total = None
        log = logs / scenario / "run.log"
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                match = COVER_LINE.match(line)
                if match and match.group("counter") == counter:
                    total = int(match.group("total"))
        directive = case.exists() and any(
            line.split("#", 1)[0].split() == ["expect", "cover", counter]
            for line in case.read_text().splitlines())
        if test is None:
            state, detail = "MISSED", "scenario not in the test list"
        elif not directive:
            state, detail = "MISSED", "scenario has no cover directive for it"
        elif total:
            state, detail = "HIT", f"{total} counted"
        else:
            state = "MISSED"
            detail = "no count in the test log" + (", test known-failing" if test["known"] else "")
        missed += state == "MISSED" and not (test and test["known"])
        lines.append(f"{state:<6} cover {counter} in {scenario}: {detail}")
    return lines, missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default="build/coverage/data", help="counts of the coverage run")
    parser.add_argument("--logs", default="build/coverage/test", help="logs of the coverage run")
    parser.add_argument("--out", default="build/coverage", help="merged counts and missed lists")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--doc", default="doc/verification.rst")
    args = parser.parse_args()

    data = ROOT / args.data
    out = ROOT / args.out
    failures = []
    try:
        tests = {test["name"]: test for test in run_tests.read_tests(ROOT / args.tests)}
        exclusions = read_exclusions(ROOT / args.exclusions)
        points = doc_cover_points(ROOT / args.doc)

        # Every simulated test must have left its counts. A simulation that stops on an error
        # writes none, which is only allowed for a known-failing test.
        inputs = defaultdict(list)
        notes = []
        for test in tests.values():
            simulated = test["kind"] == "verilator" or test["top"] == TOP_RUNNER
            if not simulated:
                continue
            path = data / f"{test['name']}.dat"
            if not path.exists() and test["known"]:
                notes.append(f"{test['name']} is known-failing and left no counts")
                continue
            if not path.exists():
                failures.append(f"{test['name']} left no counts ({path.relative_to(ROOT)})")
                continue
            builds = test_builds(test)
            if not builds:
                notes.append(f"{test['name']} sets a define that no build has and is not counted")
            for build in builds:
                inputs[build].append(path)

        for note in notes:
            print(f"NOTE {note}")
        for build in BUILDS:
            if not inputs[build]:
                failures.append(f"{build}: no counts at all")
                continue
            merged = out / f"{build}.dat"
            command = ["verilator_coverage", "--write", str(merged), *map(str, inputs[build])]
            result = subprocess.run(command, capture_output=True, text=True)
            if result.returncode != 0 or not merged.exists():
                raise ReportError(f"verilator_coverage failed for {build}: "
                                  f"{(result.stdout + result.stderr).strip()[-300:]}")
            files = rtl_files(build)
            excluded_lines, excluded_branches = excluded_places(exclusions, files,
                                                                ROOT / args.exclusions)
            counts, spans = parse_points(merged)
            results, missed = measure(counts, spans, files, excluded_lines,
                                      excluded_branches)
            (out / f"{build}_missed.txt").write_text("\n".join(missed) + "\n")

            print(f"{build} build, {len(inputs[build])} tests, "
                  f"{sum(map(len, excluded_lines.values()))} lines excluded")
            print(f"  {'file':<32} {'lines':>15}  {'branches':>15}")
            totals = [0, 0, 0, 0]
            for file in files:
                line_hit, line_count, branch_hit, branch_count = results[file]
                # Instances and continuous assignments carry no points, processes do
                if line_count == 0 and re.search(r"^\s*always", (ROOT / file).read_text(), re.M):
                    failures.append(f"{build}: {file} was never simulated")
                totals = [a + b for a, b in zip(totals, results[file])]
                print(f"  {file:<32} {figure(line_hit, line_count)}  "
                      f"{figure(branch_hit, branch_count)}")
            line_percent = percent(totals[0], totals[1])
            branch_percent = percent(totals[2], totals[3])
            print(f"  {'total':<32} {figure(totals[0], totals[1])}  {figure(totals[2], totals[3])}")
            print(f"  missed lines and branches in {(out / f'{build}_missed.txt').relative_to(ROOT)}")
            for name, value in (("lines", line_percent), ("branches", branch_percent)):
                if value < TARGET:
                    failures.append(f"{build}: {name} {value:.1f}% below {TARGET:.0f}%")

        cover_lines, missed_covers = cover_results(points, tests, ROOT / args.logs)
        print("Cover points")
        for line in cover_lines:
            print(f"  {line}")
        if missed_covers:
            failures.append(f"{missed_covers} of {len(points)} cover points missed by tests "
                            "that are not known-failing")
    except ReportError as error:
        failures.append(str(error))

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if failures:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
