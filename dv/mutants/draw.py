#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
NOTE = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of the tree,\n"
        "# never to the product, to show that the named test catches it.\n")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus\n"

# Fixed operator list, tried in this order on a drawn line; the first that applies is used
CONTROL_OPS = [
    (r"!==", "==="), (r"===", "!=="),
    (r"(?<![=!<>])==(?!=)", "!="), (r"!=(?!=)", "=="),
    (r"&&", "||"), (r"\|\|", "&&"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
    (r"\bif \(!", "if ("), (r"\bif \(", "if (!"),
]
DATA_OPS = [
    (r"(?<![+])\+(?![+=])", "-"), (r"(?<![-])-(?![-=>])", "+"),
    (r"\^", "|"), (r"(?<![&|])&(?![&])", "|"), (r"(?<![|&])\|(?![|])", "&"),
    (r"~", ""), (r"\+ 1\b", "+ 2"),
]
CONTROL_HINT = re.compile(r"\b(if|case|valid|ready|state|grant|request|enable|full|empty|hit|busy|pending|done)\b")


RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*\w*rst_n\w*\s*\)")


# Reset branches are left out: the line testing the reset and every line it
# guards, up to the matching end or the single statement it governs.
def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_sim_only = 0
    reset_depth = 0
    reset_statement = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_sim_only += 1
        elif stripped.startswith("`endif") and in_sim_only:
            in_sim_only -= 1
        code = stripped.split("//")[0].strip()
        words = re.findall(r"\b(begin|end)\b", code)
        if reset_depth:
            for word in words:
                reset_depth += 1 if word == "begin" else -1
                if not reset_depth:
                    break
            continue
        if reset_statement:
            reset_statement = not code.endswith(";")
            continue
        if RESET_BRANCH.search(code):
            after = RESET_BRANCH.split(code, 1)[1].strip()
            if after.startswith("begin"):
                reset_depth = max(words.count("begin") - words.count("end"), 0)
            elif not after.endswith(";"):
                reset_statement = True
            continue
        if in_sim_only or not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(module|input|output|parameter|localparam|logic|typedef|import|function|`)", stripped):
            continue
        code = stripped.split("//")[0]
        if "assert" in code or "$" in code:
            continue
        yield number, text


def mutate(text, control):
    code, sep, comment = text.partition("//")
    for pattern, replacement in (CONTROL_OPS if control else DATA_OPS):
        new_code, count = re.subn(pattern, replacement, code, count=1)
        if count and new_code != code:
            return new_code + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that must kill them, top:NAME for a top-level test")
    args = parser.parse_args()

    units = ROOT / "rtl/units"
    files = sorted([*units.glob(f"jun_{args.unit}.sv"), *units.glob(f"jun_{args.unit}_*.sv")])
    if not files:
        sys.exit(f"no RTL for unit {args.unit}")
    pool = []
    for path in files:
        for number, text in candidate_lines(path):
            kind = "control" if CONTROL_HINT.search(text) else "data"
            if mutate(text, kind == "control") is not None:
                pool.append(f"{path.relative_to(ROOT)}:{number}:{kind}")

    existing = []
    if TABLE.exists():
        existing = [row for row in TABLE.read_text().splitlines()
                    if row and not row.startswith(("#", "id\t"))]
    taken = {tuple(row.split("\t")[2:4]) for row in existing}
    pool = [entry for entry in pool if tuple(entry.split(":")[:2]) not in taken]

    # Each kind drawn with shuf, control taking what keeps the table at half
    kinds = [row.split("\t")[4] for row in existing]
    control = min(max((len(existing) + args.count) // 2 - kinds.count("control"), 0), args.count)
    rows = []
    for kind, wanted in (("control", control), ("data", args.count - control)):
        subset = "\n".join(entry for entry in pool if entry.endswith(kind))
        drawn = subprocess.run(["shuf", "-n", str(wanted)], input=subset, text=True,
                               capture_output=True, check=True).stdout.split()
        rows += drawn
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    with TABLE.open("a") as table:
        if not TABLE.stat().st_size:
            table.write(NOTE + HEADER)
        for entry in rows:
            file_name, number, kind = entry.split(":")
            old = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            new = mutate(old, kind == "control")
            table.write(f"M{next_id:02d}\t{args.unit}\t{file_name}\t{number}\t{kind}\t"
                        f"{old.strip()}\t{new.strip()}\t{args.test}\tdrawn\n")
            next_id += 1


if __name__ == "__main__":
    main()
