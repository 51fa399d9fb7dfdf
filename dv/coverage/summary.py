#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
POINT = re.compile(r"^C '(.*)' (\d+)$")
DIRECTIVE = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            fail(f"{path}:{number}: line not understood: {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if "t" not in fields or "f" not in fields:
            fail(f"{path}:{number}: point without type or file")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_list(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# EXCLUSIONS
# A rule is a file pattern, what it takes out (all, synthesis-off, the bodies of
# named functions or a line range START-END) and its reason.
def synthesis_off_lines(path):
    lines = set()
    stack = []  # per open conditional: is this branch seen by simulation only
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        match = DIRECTIVE.match(text)
        if match:
            word, name = match.groups()
            if word in ("ifdef", "ifndef"):
                stack.append([name == "SYNTHESIS", word == "ifndef"])
            elif word == "elsif" and stack:
                stack[-1][1] = False
            elif word == "else" and stack and stack[-1][0]:
                stack[-1][1] = not stack[-1][1]
            elif word == "endif" and stack:
                stack.pop()
            continue
        if any(synthesis and sim_only for synthesis, sim_only in stack):
            lines.add(number)
    return lines


def function_lines(path, names):
    lines = set()
    inside = False
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        match = re.search(r"\bfunction\b.*?(\w+)\s*\(", text)
        if match and match.group(1) in names:
            inside = True
            names = names - {match.group(1)}
        if inside:
            lines.add(number)
            inside = not re.search(r"\bendfunction\b", text)
    if names:
        fail(f"{path}: no function {' '.join(sorted(names))}")
    return lines


def read_exclusions(path, root, covergroups):
    rules = []
    bin_rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            fail(f"{path}:{number}: an exclusion needs a file pattern, a scope and a reason")
        pattern, scope, reason = parts
        if pattern in covergroups:
            if not scope.startswith("bins:"):
                fail(f"{path}:{number}: a covergroup exclusion takes bins:PATTERN")
            bin_rules.append((pattern, re.compile(scope[5:]), reason, number))
            continue
        files = sorted(p.relative_to(root).as_posix() for p in root.glob(pattern) if p.is_file())
        if not files:
            fail(f"{path}:{number}: {pattern} matches no file")
        rules.append((pattern, scope, reason, files, number))
    return rules, bin_rules


def excluded_lines(rules, root, path):
    table = defaultdict(set)  # file -> excluded lines, None for the whole file
    whole = set()
    for pattern, scope, _, files, number in rules:
        for name in files:
            if scope == "all":
                whole.add(name)
            elif scope == "synthesis-off":
                table[name] |= synthesis_off_lines(root / name)
            elif scope.startswith("function:"):
                table[name] |= function_lines(root / name, set(scope[9:].split(",")))
            elif re.fullmatch(r"\d+-\d+", scope):
                table[name] |= line_list(scope)
            else:
                fail(f"{path}:{number}: unknown scope {scope}")
    return whole, table


# UNITS
# A file belongs to the lint sets whose lists name it. Shared files are counted
# once, under the names of all their sets.
def unit_map(root, sets):
    owners = defaultdict(list)
    for name in sets:
        listing = root / "rtl" / f"{name}.f"
        if not listing.exists():
            fail(f"no file list {listing}")
        for text in listing.read_text().splitlines():
            text = re.sub(r"(//|#).*", "", text).strip()
            if text.endswith((".sv", ".svh")):
                owners[text].append(name)
    units = {}
    for name, listed in owners.items():
        if "common" in listed:
            units[name] = "common"
        else:
            own = [unit for unit in listed if unit != "jun_hn"]
            units[name] = "/".join(own) if own else "jun_hn"
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    mark = "" if percent(hit, total) >= TARGET else "  below 90%"
    return f"{hit}/{total} {percent(hit, total):5.1f}%{mark}"


def uncovered_runs(lines):
    runs = []
    for number in sorted(lines):
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--sets", required=True, help="lint sets whose lists name the units")
    parser.add_argument("--covers", default="dv/top/jun_hn_checker.sv",
                        help="file of the test plan's cover properties")
    parser.add_argument("--covergroups",
                        default="cg_pass cg_exclusive cg_snoop cg_copy_back_fill cg_ordered_read")
    parser.add_argument("--out", type=Path, required=True, help="folder for merged data and reports")
    parser.add_argument("results", nargs="+", type=Path, help="result files of the runs")
    args = parser.parse_args()
    root = Path.cwd()

    # RUNS
    data = []
    for result in args.results:
        status = result.read_text().split()[0] if result.exists() else "missing"
        if status != "PASS":
            fail(f"{result} is {status}, so its run gives no figure")
        dat = result.with_suffix(".dat")
        if not dat.exists() or dat.stat().st_size == 0:
            fail(f"no coverage data {dat}")
        read_points(dat)
        data.append(str(dat))

    # MERGE
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    run = subprocess.run(["verilator_coverage", "--write", str(merged)] + data,
                         capture_output=True, text=True)
    if run.returncode != 0 or not merged.exists():
        fail(f"verilator_coverage failed: {run.stderr.strip() or run.stdout.strip()}")
    points = read_points(merged)

    wanted = args.covergroups.split()
    rules, bin_rules = read_exclusions(args.exclusions, root, wanted)
    whole, excluded = excluded_lines(rules, root, args.exclusions)
    units = unit_map(root, args.sets.split())

    # LINES AND BRANCHES
    line_hits = defaultdict(int)  # (file, line) -> count
    branch_hits = defaultdict(int)  # (file, line, column, kind) -> count
    for point in points:
        name = point["f"]
        if point["t"] not in ("line", "branch") or not name.startswith("rtl/") or name in whole:
            continue
        for number in line_list(point.get("S", "")):
            if number not in excluded[name]:
                line_hits[name, number] += point["count"]
        if point.get("o") in BRANCH_KINDS and int(point["l"]) not in excluded[name]:
            branch_hits[name, int(point["l"]), point.get("n", ""), point["o"]] += point["count"]
    if not line_hits:
        fail("no RTL line points in the data")

    files = sorted({key[0] for key in line_hits} | {key[0] for key in branch_hits})
    strays = [name for name in files if name not in units]
    if strays:
        fail(f"RTL files in no lint set and not excluded: {' '.join(strays)}")

    unit_totals = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        unit_totals[units[name]][0] += count > 0
        unit_totals[units[name]][1] += 1
    for (name, *_), count in branch_hits.items():
        unit_totals[units[name]][2] += count > 0
        unit_totals[units[name]][3] += 1
    all_lines = sum(total[0] for total in unit_totals.values()), len(line_hits)
    all_branches = sum(total[2] for total in unit_totals.values()), len(branch_hits)

    # COVER POINTS
    covers = {}
    for point in points:
        if point["t"] == "user" and point["f"] == args.covers:
            covers[point.get("o", point.get("h"))] = point["count"]
    groups = defaultdict(dict)
    for point in points:
        if point["t"] == "covergroup":
            group = re.sub(r"^v_covergroup/(__vlAnonCG_)?", "", point.get("page", ""))
            name = re.sub(rf"^(__vlAnonCG_)?{re.escape(group)}\.", "", point["h"])
            groups[group][name] = groups[group].get(name, 0) + point["count"]
    missing = [group for group in wanted if group not in groups] + ([] if covers else [args.covers])

    # A bin that an exclusion names is out of the totals. An exclusion that names
    # no bin, or names a bin that was hit, is an error in the list.
    excluded_bins = defaultdict(set)
    for group, pattern, _, number in bin_rules:
        names = {name for name in groups.get(group, {}) if pattern.fullmatch(name)}
        if group in groups and not names:
            fail(f"{args.exclusions}:{number}: {pattern.pattern} names no bin of {group}")
        hit = sorted(name for name in names if groups[group][name] > 0)
        if hit:
            fail(f"{args.exclusions}:{number}: excluded bin {hit[0]} of {group} was hit")
        excluded_bins[group] |= names

    # REPORT
    report = [f"coverage of rtl/ from {len(data)} runs, merged in {merged}",
              f"{'unit':<16} {'lines':<24} branches"]
    for unit in sorted(unit_totals):
        lines_hit, lines_total, branches_hit, branches_total = unit_totals[unit]
        report.append(f"{unit:<16} {figure(lines_hit, lines_total):<24} "
                      f"{figure(branches_hit, branches_total)}")
    report.append(f"{'all RTL':<16} {figure(*all_lines):<24} {figure(*all_branches)}")
    cover_hit = sum(count > 0 for count in covers.values())
    parts = [f"cover properties {cover_hit}/{len(covers)}"]
    total_hit, total = cover_hit, len(covers)
    bins_missed = []
    for group in (group for group in wanted if group in groups):
        kept = {name: count for name, count in groups[group].items() if name not in excluded_bins[group]}
        hit = sum(count > 0 for count in kept.values())
        parts.append(f"{group} {hit}/{len(kept)}")
        total_hit += hit
        total += len(kept)
        bins_missed += [f"{group} {name}" for name, count in sorted(kept.items()) if count == 0]
    report.append(f"cover points {total_hit}/{total} {percent(total_hit, total):.1f}% "
                  f"({', '.join(parts)})")
    missed = sorted(name for name, count in covers.items() if count == 0)
    if missed:
        report.append(f"cover properties never hit: {' '.join(missed)}")
    if missing:
        report.append(f"cover points missing from the data: {' '.join(missing)}")
    if bins_missed:
        report.append(f"{len(bins_missed)} bins neither hit nor excluded, listed in bins_missed.txt")
    below = [unit for unit, totals in sorted(unit_totals.items())
             if percent(totals[0], totals[1]) < TARGET or percent(totals[2], totals[3]) < TARGET]
    if below:
        report.append(f"units below 90% of lines or branches: {' '.join(below)}")
    # VERDICT
    failed = missing or missed or bins_missed or below
    report.append("coverage: FAIL" if failed else "coverage: PASS")
    print("\n".join(report))
    (args.out / "summary.txt").write_text("\n".join(report) + "\n")

    # Uncovered line runs, largest first, and the exclusions as applied
    uncovered = defaultdict(set)
    for (name, number), count in line_hits.items():
        if count == 0:
            uncovered[name].add(number)
    runs = [(high - low + 1, name, low, high) for name in uncovered
            for low, high in uncovered_runs(uncovered[name])]
    with open(args.out / "uncovered.txt", "w") as out:
        for size, name, low, high in sorted(runs, key=lambda run: (-run[0], run[1], run[2])):
            out.write(f"{name}:{low}-{high} {units[name]} {size} lines\n")
        for (name, number, column, kind), count in sorted(branch_hits.items()):
            if count == 0:
                out.write(f"{name}:{number}:{column} {units[name]} branch {kind} never taken\n")
    with open(args.out / "excluded.txt", "w") as out:
        for name in sorted(whole):
            out.write(f"{name} whole file\n")
        for name in sorted(excluded):
            for low, high in uncovered_runs(excluded[name]):
                out.write(f"{name}:{low}-{high}\n")
    for group in wanted:
        with open(args.out / f"{group}.txt", "w") as out:
            for bin_name, count in sorted(groups[group].items()):
                mark = " excluded" if bin_name in excluded_bins[group] else ""
                out.write(f"{bin_name} {count}{mark}\n")
    (args.out / "bins_missed.txt").write_text("".join(f"{line}\n" for line in bins_missed))
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
