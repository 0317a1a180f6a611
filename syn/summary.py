#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SHOWN_PATHS = 10


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} not found")
    return path.read_text()


def fields(path, names):
    values = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match or match[1] not in names:
            fail(f"{path}: unexpected line '{line}'")
        values[match[1]] = float(match[2])
    missing = [name for name in names if name not in values]
    if missing:
        fail(f"{path}: missing {', '.join(missing)}")
    return values


def paths(path):
    text = read(path)
    blocks = re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]
    if not blocks:
        fail(f"{path}: no timing paths")
    result = []
    for block in blocks:
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not (start and end and slack):
            fail(f"{path}: path without start point, end point or slack")
        result.append((float(slack[1]), start[1], end[1]))
    return result


def main():
    if len(sys.argv) != 2:
        fail("usage: summary.py <timing report folder>")
    folder = Path(sys.argv[1])
    counts = fields(folder / "counts.rpt", ["cells", "macros"])
    endpoints = fields(folder / "endpoints.rpt", ["worst_slack", "tns", "failing_endpoints"])
    worst = paths(folder / "setup_paths.rpt")

    if abs(worst[0][0] - endpoints["worst_slack"]) > 0.5:
        fail("worst path slack and worst endpoint slack disagree")

    print("slow corner before placement, clock clk_i, times in ps")
    print(f"{'cells':<20}{int(counts['cells']):>10}")
    print(f"{'macros':<20}{int(counts['macros']):>10}")
    print(f"{'worst slack':<20}{endpoints['worst_slack']:>10.1f}")
    print(f"{'total neg. slack':<20}{endpoints['tns']:>10.1f}")
    print(f"{'failing endpoints':<20}{int(endpoints['failing_endpoints']):>10}")
    print()
    print(f"{'slack':>10}  start point -> end point")
    for slack, start, end in worst[:SHOWN_PATHS]:
        print(f"{slack:>10.1f}  {start} -> {end}")

    # exit status 2 tells a timing failure apart from an unreadable report (1)
    if endpoints["failing_endpoints"] > 0:
        print("error: setup timing fails at the slow corner", file=sys.stderr)
        sys.exit(2)


if __name__ == "__main__":
    main()
