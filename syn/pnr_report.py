#!/usr/bin/env python3
import re
import sys
from pathlib import Path


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_report.py REPORTS_DIR")
    reports = Path(sys.argv[1])

    # Sections of the corner report, each up to the next section line
    sections = {}
    name = None
    for line in read(reports / "6_corners.rpt").splitlines():
        if line.startswith("section "):
            name = line.split(None, 1)[1]
            sections[name] = []
        elif name is not None:
            sections[name].append(line)

    if "nets" not in sections:
        fail("the corner report has no nets section")
    counts = {}
    for line in sections.pop("nets"):
        match = re.fullmatch(r"(signal|routed) nets (\d+)", line.strip())
        if match:
            counts[match.group(1)] = int(match.group(2))
    if set(counts) != {"signal", "routed"}:
        fail("the nets section lacks the signal or routed count")

    slacks = {}
    for name, lines in sections.items():
        values = [float(match.group(1)) for line in lines
                  if (match := re.match(r"\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line))]
        # One path for each path group (clock and asynchronous), of which the worst counts
        if not values:
            fail(f"section {name} holds no slack")
        slacks[name] = min(values)
    corners = sorted({name.split()[0] for name in slacks})
    if not corners:
        fail("the corner report holds no slack")
    for corner in corners:
        for delay in ("max", "min"):
            if f"{corner} {delay}" not in slacks:
                fail(f"no {delay} slack for corner {corner}")

    # The router writes one block per violation, each opening with its type
    drc_text = read(reports / "5_route_drc.rpt")
    violations = len(re.findall(r"^\s*violation type:", drc_text, re.MULTILINE))

    print(f"routed nets {counts['routed']} of {counts['signal']}")
    print(f"router DRC violations {violations}")
    for corner in corners:
        print(f"corner {corner}: setup {slacks[corner + ' max']:.1f} ps, "
              f"hold {slacks[corner + ' min']:.1f} ps")

    met = (counts["routed"] == counts["signal"] and violations == 0
           and all(value >= 0 for value in slacks.values()))
    print("layout " + ("met" if met else "not met"))
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
