#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys
from collections import defaultdict

parser = argparse.ArgumentParser()
for option in ("--results", "--data", "--waivers", "--testplan", "--out", "--expect"):
    parser.add_argument(option, required=True)
args = parser.parse_args()
out = pathlib.Path(args.out)
out.mkdir(parents=True, exist_ok=True)
errors = []

# Every listed test must have a result, and only tests that passed are counted, so a failing
# test that still wrote its data file adds nothing to the goals.
files = []
expected = args.expect.split()
if not expected:
    sys.exit("error: no tests listed")
for test in expected:
    result = pathlib.Path(args.results) / test.replace("/", ".")
    data = pathlib.Path(args.data) / (result.name + ".dat")
    if not result.exists():
        errors.append(f"no result for {test}")
        continue
    outcome = result.read_text().split("|", 1)[0]
    if outcome not in ("pass", "fail"):
        errors.append(f"cannot parse the result of {test}")
    elif outcome == "fail":
        print(f"not counted: {test}, which failed")
    elif data.exists():
        files.append(str(data))
    else:
        errors.append(f"no coverage data from {test}")
if not files:
    sys.exit("error: no coverage data files")

merged = out / "merged.dat"
subprocess.run(["verilator_coverage", "--write", str(merged)] + files, check=True)
subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                str(merged)], check=True, stdout=subprocess.DEVNULL)

# waivers: file:line[:comment] followed by the reason
waivers = {}
for text in pathlib.Path(args.waivers).read_text().splitlines():
    if text.strip() and not text.startswith("#"):
        where, _, reason = text.partition(" ")
        if not reason.strip():
            errors.append(f"waiver without a reason: {text}")
        waivers[where] = 0

# merge instances of one point; keep the lines each point covers
points = defaultdict(int)
point_lines = {}
named = defaultdict(int)
for text in merged.read_text().splitlines():
    if text.startswith("#"):
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)", text)
    if not match:
        errors.append(f"cannot parse coverage line: {text}")
        continue
    key = dict(field.split("\x02", 1) for field in match[1].split("\x01") if field)
    count = int(match[2])
    if key.get("t") == "user":
        named[key.get("o", "")] += count
    elif key.get("t") == "covergroup":
        named[key.get("h", "")] += count
    elif key.get("f", "").startswith("rtl/") and key.get("t") in ("line", "branch"):
        where = f"{key['f']}:{key['l']}"
        waived = [w for w in (where, f"{where}:{key.get('o')}") if w in waivers]
        for w in waived:
            waivers[w] += 1
        if waived:
            continue
        kind = "branch" if key["t"] == "branch" or key.get("o") == "case" else "line"
        ident = (kind, key["f"], int(key["l"]), key.get("n"), key.get("o"))
        points[ident] += count
        spans = key.get("S", key["l"]).split(",")
        point_lines[ident] = [(key["f"], n) for span in spans
                              for n in range(int(span.split("-")[0]), int(span.split("-")[-1]) + 1)]
errors += [f"waiver matches no point: {w}" for w, used in waivers.items() if not used]
measured = {ident[1] for ident in points}
# A module that only connects others (no always block and no assign) has no line or branch to
# measure, so only files with logic must show up in the data.
for source in sorted(pathlib.Path("rtl").rglob("*.sv")):
    text = source.read_text()
    has_logic = re.search(r"^\s*(always\w*|assign)\b", text, re.M)
    if re.search(r"^module ", text, re.M) and has_logic and str(source) not in measured:
        errors.append(f"no coverage points from {source}")

# a source line is hit when any point that covers it is hit
lines = defaultdict(int)
for ident, count in points.items():
    for place in point_lines[ident]:
        lines[place] = max(lines[place], count)
branches = {ident: count for ident, count in points.items() if ident[0] == "branch"}
report = []
for name, table in (("lines", lines), ("branches", branches)):
    if not table:
        errors.append(f"no {name} of rtl/ in the coverage data")
    hit = sum(1 for count in table.values() if count)
    percent = 100.0 * hit / len(table) if table else 0.0
    report.append(f"{name}: {hit} of {len(table)} hit, {percent:.2f}%")
    if percent < 90.0:
        errors.append(f"{name} below 90%")
holes = sorted(f"{i[1]}:{i[2]} {i[4]}" for i, count in branches.items() if not count)
holes += sorted(f"{f}:{n} line" for (f, n), count in lines.items() if not count)
(out / "holes.txt").write_text("".join(h + "\n" for h in holes))

# cover points of the test plan
plan = re.findall(r"^\s*\* - ``((?:cov|cg)_[\w.]+)``\s*$", pathlib.Path(args.testplan).read_text(),
                  re.M)
if not plan:
    errors.append("no cover points found in the test plan")
errors += [f"cover point {name} listed twice in the test plan"
           for name in sorted({n for n in plan if plan.count(n) > 1})]
errors += [f"cover point {name} is not in the test plan"
           for name in sorted(set(named) - set(plan)) if re.match(r"(cov|cg)_", name)]
for name in plan:
    if name not in named:
        errors.append(f"cover point {name} missing from the coverage data")
    elif named[name] == 0:
        errors.append(f"cover point {name} never hit")
    report.append(f"{name}: {named.get(name, 'missing')}")
report.append(f"cover points hit: {sum(1 for n in plan if named.get(n))} of {len(plan)}")

(out / "report.txt").write_text("".join(r + "\n" for r in report + errors))
print("\n".join(report))
for error in errors:
    print(f"error: {error}")
sys.exit(1 if errors else 0)
