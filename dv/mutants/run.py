#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the tree and run the test that must catch it."""
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"


def rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().split("\n") if path.exists() else []
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A moved line is found by its text, when exactly one line holds it
        moved = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            return "line gone"
        index = moved[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def make(tree, *arguments):
    return subprocess.run(["make", *arguments], cwd=tree, capture_output=True, text=True)


# A row whose status starts with "equivalent" is closed by a proof, not a test. The
# mutated module, renamed, is read beside the unit's own files, both are flattened
# and the Yosys equivalence passes must prove every output and register equal.
# A proof that does not close, cannot run or runs out of time fails the row.
# equiv_struct first merges the cells the two copies share, which halves the time
# of the SAT passes on a large module, and every pair left must still be proven.
EQUIV_TIMEOUT = 1800


def prove_equivalent(row, tree):
    mutated = tree / row["file"]
    found = re.search(r"^module\s+(\w+)", mutated.read_text(), re.MULTILINE)
    if not found:
        return "proof did not run"
    name = found.group(1)
    folder = tree / "build/equiv"
    folder.mkdir(parents=True, exist_ok=True)
    renamed = folder / f"{name}_mutant.sv"
    renamed.write_text(re.sub(rf"^module\s+{name}\b", f"module {name}_mutant", mutated.read_text(),
                              count=1, flags=re.MULTILINE))
    script = folder / "equiv.ys"
    script.write_text("\n".join([
        f"read_slang -D SYNTHESIS -Wno-range-oob -f {ROOT / 'rtl' / (row['unit'] + '.f')} {renamed}"
        f" --top {name} --top {name}_mutant",
        "proc",
        f"flatten {name} {name}_mutant",
        "opt_clean",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        "async2sync",
        f"equiv_make {name} {name}_mutant equiv",
        "hierarchy -top equiv",
        "equiv_struct -icells",
        "equiv_simple -seq 2",
        "equiv_induct -seq 2",
        "equiv_status -assert",
        "",
    ]))
    try:
        proved = subprocess.run(["yosys", "-q", "-l", str(folder / "equiv.log"), str(script)], cwd=ROOT,
                                capture_output=True, text=True, timeout=EQUIV_TIMEOUT)
    except (OSError, subprocess.TimeoutExpired):
        return "proof did not run"
    log = (folder / "equiv.log").read_text() if (folder / "equiv.log").exists() else ""
    if proved.returncode == 0 and "Equivalence successfully proven!" in log:
        return "equivalent"
    if "unproven $equiv cells" in proved.stdout + proved.stderr + log:
        return "not proved equivalent"
    return "proof did not run"


# A fault that stops the lint or the simulator build is no kill, and neither is a
# run cut off by the wall-clock limit. Only a finished run that fails counts.
def run_one(row, work, seeds):
    tree = work / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
    problem = apply(row, tree)
    if problem:
        return problem
    linted = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "+define+JUN_RAM_MACROS",
                             "-f", "rtl/common/sim/macro_models.f", "-f", f"rtl/{row['unit']}.f"],
                            cwd=tree, capture_output=True, text=True)
    if linted.returncode != 0:
        return "does not build"
    if row.get("status", "").startswith("equivalent"):
        return prove_equivalent(row, tree)
    if row["test"].startswith("top:"):
        return run_top(tree, row["test"][4:], seeds)
    built = make(tree, f"build/sim-build/{row['test']}.result")
    if built.returncode != 0 or not (tree / f"build/sim-build/{row['test']}.result").read_text().startswith("PASS"):
        return "does not build"

    tested = make(tree, "test", f"TESTS={row['test']}", f"SEEDS={seeds}", "JOBS=1", "TOP_PASSING=",
                  "TOP_KNOWN_FAIL=", "TOP_CONFIGS=", "TOP_CONFIG_PAIRS=", "TOP_CONFIG_KNOWN_FAIL=")
    failures = re.findall(r"^FAIL .*", tested.stdout, re.MULTILINE)
    if tested.returncode == 0 and not failures:
        return "survived"
    if not failures:
        return "did not run"
    if all("timed out" in line for line in failures):
        return "timed out"
    return "killed"


# A top-level run that never printed the testbench's opening line did not build.
# The first failing seed kills, the cycle watchdog included.
def run_top(tree, name, seeds):
    outcome = "survived"
    for seed in seeds.split():
        stem = tree / f"build/top/{name}/seed{seed}"
        tested = make(tree, f"{stem.relative_to(tree)}.result")
        result = stem.with_suffix(".result")
        if result.exists() and result.read_text().startswith("PASS"):
            continue
        if "timed out" in tested.stdout:
            outcome = "timed out"
            continue
        log = stem.with_suffix(".log")
        if not log.exists() or not re.search(rf"^test {name}, seed", log.read_text(), re.MULTILINE):
            return "does not build"
        return "killed"
    return outcome


def selected_rows(units, ids=""):
    selected = [row for row in rows() if row["unit"] in units.split()]
    if ids:
        selected = [row for row in selected if row["id"] in ids.split()]
    if not selected:
        sys.exit("mutants: no rows for " + units)
    return selected


# LIST
# Proofs run longest, then top-level tests, so they are handed out first.
def list_rows(selected):
    def order(row):
        if row.get("status", "").startswith("equivalent"):
            return 0
        return 1 if row["test"].startswith("top:") else 2
    print(" ".join(row["id"] for row in sorted(selected, key=order)))


# ONE ROW
# A row that does not build or whose line is gone leaves the table.
def run_row(row, work, seeds):
    start = time.monotonic()
    outcome = run_one(row, work, seeds)
    waived = row.get("status", "").startswith("waived")
    good = outcome in ("killed", "equivalent") or (outcome == "survived" and waived)
    note = ", remove the row" if outcome in ("does not build", "line gone") else ""
    line = f"{'PASS' if good else 'FAIL'} mutant {row['id']} {row['file']}:{row['line']} {outcome}{note}"
    (work / f"{row['id']}.result").write_text(line + "\n")
    print(f"{line} ({time.monotonic() - start:.0f} s)")


# SUMMARY
# A row without a result file failed to run.
def summary(selected, work):
    failed = 0
    counts = {kind: 0 for kind in ("killed", "equivalent", "survived")}
    for row in selected:
        result = work / f"{row['id']}.result"
        line = result.read_text().strip() if result.exists() else ""
        if not line.startswith("PASS"):
            failed += 1
        if not line:
            print(f"FAIL mutant {row['id']} {row['file']}:{row['line']} left no result")
        for kind in counts:
            if line.endswith(f" {kind}"):
                counts[kind] += 1
    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} equivalent, {counts['survived']} survived")
    print(f"mutants: {len(selected) - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="units whose rows run")
    parser.add_argument("--seeds", default="1 2 3")
    parser.add_argument("--ids", default="", help="only these rows")
    parser.add_argument("--out", default=str(ROOT / "build/mutants"), help="copies and result files")
    parser.add_argument("--list", action="store_true", help="print the ids of the rows, longest first")
    parser.add_argument("--summary", action="store_true", help="count the result files of the rows")
    args = parser.parse_args()
    selected = selected_rows(args.units, args.ids)
    work = Path(args.out).resolve()
    if args.list:
        list_rows(selected)
    elif args.summary:
        sys.exit(summary(selected, work))
    else:
        work.mkdir(parents=True, exist_ok=True)
        for row in selected:
            run_row(row, work, args.seeds)


if __name__ == "__main__":
    main()
