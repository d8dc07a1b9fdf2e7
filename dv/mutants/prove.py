#!/usr/bin/env python3
"""Prove a mutant equivalent to the unchanged module with Yosys equivalence checking."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

SEQUENCE_DEPTH = 3
PROOF_TIMEOUT = 3600

SCRIPT = """\
read_slang {sources} {gold} --top {top}
prep -flatten -top {top}
memory -nomap
rename {top} gold
design -stash gold
read_slang {sources} {gate} --top {top}
prep -flatten -top {top}
memory -nomap
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make {blacklist} gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq {depth}
equiv_induct -seq {depth}
equiv_status -assert
"""


def read_proofs(path):
    proofs = {}
    for line in Path(path).read_text().splitlines():
        if line and not line.startswith("#"):
            mutant_id, sources, unmatched = line.split("\t")
            proofs[mutant_id] = (sources.split(), [] if unmatched == "-" else unmatched.split())
    return proofs


def prove(row, proofs, work):
    """Return (proved, detail)."""
    if row["id"] not in proofs:
        return False, "no proof in dv/mutants/proofs.tsv"
    sources, unmatched = proofs[row["id"]]
    folder = Path(work).resolve() / "proof" / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    import run  # run.py imports this file

    gold = Path(row["file"]).resolve()
    lines = gold.read_text().split("\n")
    index = run.find_line(lines, row)
    if index is None:
        return False, f"'{row['old']}' is no longer in {row['file']}"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    gate = folder / gold.name
    gate.write_text("\n".join(lines))

    # Unmatched registers are checked through the logic they drive, over the unrolled cycles.
    blacklist = ""
    if unmatched:
        (folder / "unmatched.txt").write_text("\n".join(unmatched) + "\n")
        blacklist = f"-blacklist {folder / 'unmatched.txt'}"
    script = folder / "equiv.ys"
    script.write_text(SCRIPT.format(sources=" ".join(str(Path(s).resolve()) for s in sources),
                                    gold=gold, gate=gate, top=gold.stem, blacklist=blacklist,
                                    depth=SEQUENCE_DEPTH))
    log = folder / "equiv.log"
    if log.exists():
        log.unlink()
    returncode = run_tests.run_logged(["yosys", "-q", "-l", str(log), str(script)],
                                      folder / "yosys.out", folder, PROOF_TIMEOUT)
    if returncode is None:
        return False, f"proof timed out after {PROOF_TIMEOUT} s, see {log}"
    text = log.read_text(errors="replace") if log.exists() else ""
    if returncode != 0 or "Equivalence successfully proven!" not in text:
        return False, f"not proved, see {log}"
    return True, f"proved with equiv_induct, see {log}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--proofs", default="dv/mutants/proofs.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()

    import run

    rows = {row["id"]: row for row in run.read_rows(args.table)}
    proofs = read_proofs(args.proofs)
    failed = 0
    for mutant_id in args.ids:
        if mutant_id not in rows:
            print(f"FAIL {mutant_id} is not in {args.table}")
            failed += 1
            continue
        proved, detail = prove(rows[mutant_id], proofs, args.work)
        print(f"{'PROVED' if proved else 'FAIL'} {mutant_id} {detail}")
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
