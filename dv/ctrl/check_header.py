#!/usr/bin/env python3
"""Check sw/cbd_regs.h against the register map that the control unit answers on the bus."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

HEADER = "sw/cbd_regs.h"
FILE_LIST = "dv/ctrl/tb_cbd_ctrl.f"
TOP = "tb_cbd_ctrl"

DEFINE = re.compile(r"#define\s+(CBD_\w+)(\((\w+)\))?\s+(.+?)\s*(/\*.*)?$")
LINE = re.compile(r"(REG|RESET) (\w+)(?:\((\d+)\))? (0x[0-9a-fA-F]+)$")
LITERAL = re.compile(r"\b(0x[0-9a-fA-F]+|\d+)(?:ull|ul|u)\b", re.IGNORECASE)
SAFE = re.compile(r"[0-9a-fA-FxX()+*<>|&~ ]*")


def evaluate(text, macros, argument=None, depth=0):
    """Value of a constant C expression that uses only literals, other macros and one argument."""
    if depth > 8:
        raise ValueError(f"macros nest too deeply in '{text}'")
    text = LITERAL.sub(r"\1", text)
    if argument is not None:
        text = re.sub(r"\b" + argument[0] + r"\b", str(argument[1]), text)
    for name in re.findall(r"\bCBD_\w+\b", text):
        if name not in macros or macros[name][0] is not None:
            raise ValueError(f"'{name}' is not a constant macro")
        text = text.replace(name, f"({evaluate(macros[name][1], macros, None, depth + 1)})")
    if not SAFE.fullmatch(text):
        raise ValueError(f"cannot evaluate '{text}'")
    return eval(text, {"__builtins__": {}})


def read_header(path):
    macros = {}
    for line in Path(path).read_text().splitlines():
        match = DEFINE.match(line.strip())
        if match:
            macros[match.group(1)] = (match.group(3), match.group(4))
    return macros


def run_testbench(root, work):
    """Build the unit testbench and run it in map-only mode, returning its output."""
    obj = work / "obj"
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "--top-module", TOP, "-f", FILE_LIST, "-Mdir", str(obj)]
    try:
        result = subprocess.run(build, cwd=root, capture_output=True, text=True, timeout=900)
    except FileNotFoundError:
        sys.exit("FAIL verilator not found")
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        sys.exit("FAIL testbench build")
    result = subprocess.run([str(obj / f"V{TOP}"), "+map_only", "+name=map"], cwd=root,
                            capture_output=True, text=True, timeout=600)
    if result.returncode != 0 or "PASS map" not in result.stdout.splitlines():
        print(result.stdout[-3000:])
        sys.exit("FAIL testbench run")
    return result.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", default="ctrl_header", help="name printed on the PASS line")
    parser.add_argument("--log", help="output of a testbench run, instead of running it here")
    parser.add_argument("--root", default=".", help="repository root")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    if args.log:
        output = Path(args.log).read_text()
    else:
        work = root / "build" / "test" / args.name
        work.mkdir(parents=True, exist_ok=True)
        output = run_testbench(root, work)

    problems = []
    macros = read_header(root / HEADER)
    registers = {}
    resets = {}
    for line in output.splitlines():
        if not line.startswith(("REG ", "RESET ")):
            continue
        match = LINE.fullmatch(line.strip())
        if not match:
            problems.append(f"unparsed line '{line}'")
            continue
        kind, name, index, value = match.groups()
        key = (name, None if index is None else int(index))
        (registers if kind == "REG" else resets)[key] = int(value, 16)

    if not registers:
        problems.append("the testbench printed no register map")

    # Every mapped offset has its macro, with the same value
    for (name, index), offset in sorted(registers.items(), key=lambda item: item[1]):
        macro = f"CBD_REG_{name}"
        label = name if index is None else f"{name}({index})"
        if macro not in macros:
            problems.append(f"{label} at 0x{offset:03x} has no {macro}")
            continue
        parameter, text = macros[macro]
        if (parameter is None) != (index is None):
            problems.append(f"{macro} and the map disagree on whether {name} is an array")
            continue
        try:
            value = evaluate(text, macros, None if index is None else (parameter, index))
        except ValueError as error:
            problems.append(f"{macro}: {error}")
            continue
        if value != offset:
            problems.append(f"{label}: header 0x{value:03x}, register map 0x{offset:03x}")

    # Every offset macro names a mapped register
    arrays = {name for name, index in registers if index is not None}
    scalars = {name for name, index in registers if index is None}
    for macro, (parameter, _) in macros.items():
        if not macro.startswith("CBD_REG_"):
            continue
        name = macro[len("CBD_REG_"):]
        if name not in (arrays if parameter else scalars):
            problems.append(f"{macro} names no register of the map")

    # Reset values given in the header
    checked = 0
    for macro, (parameter, text) in macros.items():
        if not macro.startswith("CBD_RESET_"):
            continue
        name = macro[len("CBD_RESET_"):]
        if parameter is not None or (name, None) not in resets:
            problems.append(f"{macro} has no reset value read from the map")
            continue
        try:
            value = evaluate(text, macros)
        except ValueError as error:
            problems.append(f"{macro}: {error}")
            continue
        checked += 1
        if value != resets[(name, None)]:
            problems.append(f"{macro}: header 0x{value:08x}, read 0x{resets[(name, None)]:08x}")

    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{len(registers)} offsets and {checked} reset values compared")
    if problems:
        return 1
    print(f"PASS {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
