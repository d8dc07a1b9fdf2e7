#!/usr/bin/env python3
"""Run one top-level scenario on the synthesized small build in Icarus and check it."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import cbd_model  # noqa: E402
import check  # noqa: E402
import gen_stim  # noqa: E402

WORK = ROOT / "build" / "gate"
NETLIST = ROOT / "build/synth/top_small/results/asap7/top_small/base/1_2_yosys.v"
MACRO_MODELS = ROOT / "dv/common/asap7_macro_models.sv"
TESTBENCH = ROOT / "dv/gate/tb_cbd_gate.sv"


def frame_len_min():
    """The netlist keeps the default FRAME_LEN_MIN of cbd_top, so the model must use it too."""
    text = (ROOT / "rtl/cbd_top.sv").read_text()
    found = re.search(r"FRAME_LEN_MIN\s*=\s*\d+'d([0-9_]+)", text)
    if not found:
        raise SystemExit("FAIL gate cannot read the FRAME_LEN_MIN default of cbd_top")
    return int(found.group(1).replace("_", ""))


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise SystemExit("FAIL gate FLOW_HOME is not set")
    folder = Path(flow) / "platforms/asap7/verilog/stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    if len(models) < 2 or not all(path.exists() for path in models):
        raise SystemExit(f"FAIL gate no ASAP7 cell models in {folder}")
    return models


def run(command, log, timeout):
    started = time.monotonic()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return None, time.monotonic() - started
    return result.returncode, time.monotonic() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="?", default="regs_strobe",
                        help="scenario in dv/tests/cases without link words")
    parser.add_argument("--netlist", type=Path, default=NETLIST)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per step")
    args = parser.parse_args()
    name = args.name
    netlist = args.netlist.resolve()
    if not netlist.exists():
        print(f"FAIL gate {name}: no netlist {netlist}, run make synth first")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    # Stimulus at the netlist's frame length limit
    text = gen_stim.generate(name)
    text = re.sub(r"^frame_len_min \d+$", f"frame_len_min {frame_len_min()}", text, flags=re.M)
    stim = cbd_model.Stimulus(text, name)
    if stim.build != "small":
        print(f"FAIL gate {name}: scenario is for the {stim.build} build")
        return 1
    stim_path = WORK / f"{name}.stim"
    out_path = WORK / f"{name}.out"
    stim_path.write_text(text)
    out_path.unlink(missing_ok=True)

    # Build
    binary = WORK / "tb.vvp"
    command = ["iverilog", "-g2012", "-s", "tb_cbd_gate", "-o", str(binary), str(TESTBENCH),
               str(netlist), str(MACRO_MODELS)] + [str(path) for path in cell_models()]
    code, seconds = run(command, WORK / "build.log", args.timeout)
    print(f"  build {seconds:.0f} s, log build/gate/build.log")
    if code != 0:
        print(f"FAIL gate {name}: Icarus build " + ("timed out" if code is None else "failed"))
        return 1

    # Simulate
    log = WORK / f"{name}.log"
    command = ["vvp", "-n", str(binary), f"+stim={stim_path}", f"+out={out_path}"]
    code, seconds = run(command, log, args.timeout)
    lines = log.read_text(errors="replace").splitlines()
    print(f"  simulation {seconds:.0f} s, log build/gate/{name}.log")
    for line in lines:
        if line.startswith(("tb:", "ERROR", "FAIL")):
            print(f"  {line}")
    if code != 0 or "PASS gate" not in lines:
        reason = "timed out" if code is None else "no PASS from the testbench"
        print(f"FAIL gate {name}: {reason}")
        return 1

    # Compare with the reference model
    checker = check.Checker(stim, check.Observed(out_path.read_text()))
    passed = checker.run()
    for line in checker.info:
        print(f"  {line}")
    if not passed:
        print(f"FAIL gate {name} ({len(checker.failures)} differences)")
        for line in checker.failures[:check.SHOWN]:
            print(f"  {line}")
        return 1
    print(f"PASS gate {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
