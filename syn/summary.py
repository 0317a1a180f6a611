#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

SHOWN_PATHS = 10
LAYOUT_FIELDS = [
    "cells",
    "macros",
    "cell_area",
    "core_area",
    "unrouted_nets",
    "wc_setup_slack",
    "wc_setup_tns",
    "wc_hold_slack",
    "wc_hold_tns",
    "bc_setup_slack",
    "bc_setup_tns",
    "bc_hold_slack",
    "bc_hold_tns",
    "setup_failing_endpoints",
    "hold_failing_endpoints",
]
DRC_METRIC = "detailedroute__route__drc_errors"
# messages of OpenROAD's hold repair when it gives up
REPAIR_STOPS = [
    "Max buffer count reached",
    "Unable to repair all hold violations",
    "Unable to repair all hold checks within margin",
]
# least slack of a path between units before placement, a tenth of the clock period, because
# no layout run times such a path with its wires
CROSSING_MARGIN = 222.0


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
    return sorted(result)


def row(name, value, digits=1):
    print(f"{name:<24}{value:>10.{digits}f}")


PATH_LINE = re.compile(
    r"(worst|hold|unit:\S+|pair|inputs|outputs|combining) (-?\d+\.\d) (\d+) (\S+) (\S+) (\S+) (\S+) (\S+) (\S+)"
)
UNIT_LINE = re.compile(r"unit (\S+) (\S+) (\d+) (\d+\.\d) (\d+) (\d+)")


def path_lines(path, skip=()):
    result = []
    for line in read(path).splitlines():
        if line.split(" ")[0] in skip:
            continue
        match = PATH_LINE.fullmatch(line.strip())
        if not match:
            fail(f"{path}: unexpected line '{line}'")
        section, slack, depth, start, end, start_unit, end_unit, through, nets = match.groups()
        if len(through.split(",")) != len(nets.split(",")) + (nets != "-"):
            fail(f"{path}: units and boundary nets do not agree in '{line}'")
        result.append(
            {
                "section": section,
                "slack": float(slack),
                "depth": int(depth),
                "start": start,
                "end": end,
                "start_unit": start_unit,
                "end_unit": end_unit,
                "through": through.split(","),
                "nets": [] if nets == "-" else nets.split(","),
            }
        )
    return result


def section(lines, name, path):
    found = [line for line in lines if line["section"] == name]
    if not found:
        fail(f"{path}: no {name} path")
    return found


def show_paths(lines):
    print(f"{'slack':>10}{'depth':>7}  start point -> end point")
    for line in lines:
        print(f"{line['slack']:>10.1f}{line['depth']:>7}  {line['start']} -> {line['end']}")
        units = line["through"][0]
        for unit, net in zip(line["through"][1:], line["nets"]):
            units += f" > ({net}) > {unit}"
        print(f"{'':>19}{units}")


def crossing_pairs(folder, units):
    path = folder / "crossing_pairs.rpt"
    text = read(path).splitlines()
    if text[-1:] != [f"pairs {len(units)}"]:
        fail(f"{path}: no closing line for {len(units)} units")
    lines = path_lines(path, skip=("pairs",))
    found = [(line["start_unit"], line["end_unit"]) for line in lines]
    if not lines or len(set(found)) != len(found) or not set(sum(found, ())) <= set(units):
        fail(f"{path}: pairs of units missing, repeated or unknown")
    paths(folder / "crossing_paths.rpt")

    print(f"worst path of each pair of units, at least {CROSSING_MARGIN:.0f} ps of slack")
    print(f"{'slack':>10}{'depth':>7}  start unit -> end unit: start point -> end point")
    short = 0
    for line in sorted(lines, key=lambda line: line["slack"]):
        short += line["slack"] < CROSSING_MARGIN
        mark = "! " if line["slack"] < CROSSING_MARGIN else "  "
        print(f"{line['slack']:>10.1f}{line['depth']:>7}{mark}{line['start_unit']} -> "
              f"{line['end_unit']}: {line['start']} -> {line['end']}")
    return short


def crossing_hold(folder, units, design):
    path = folder / "crossing_hold.rpt"
    text = read(path).splitlines()
    if text[-1:] != [f"pairs {len(units)}"]:
        fail(f"{path}: no closing line for {len(units)} units")
    lines = path_lines(path, skip=("pairs",))
    if not lines:
        fail(f"{path}: no pair of units")

    # The block's outputs are held to their budget by the layout of the unit that drives them.
    print("worst hold path of each pair of units, fast and slow corner, at least 0 ps of slack")
    print(f"{'slack':>10}{'depth':>7}  start unit -> end unit: start point -> end point")
    failing = 0
    for line in sorted(lines, key=lambda line: line["slack"]):
        output = line["end_unit"] == design
        short = line["slack"] < 0 and not output
        failing += short
        mark = "! " if short else "  "
        note = " (block output)" if output else ""
        print(f"{line['slack']:>10.1f}{line['depth']:>7}{mark}{line['start_unit']} -> "
              f"{line['end_unit']}: {line['start']} -> {line['end']}{note}")
    return failing


def unit_table(folder, counts, lines):
    path = folder / "units.rpt"
    units = []
    for line in read(path).splitlines():
        match = UNIT_LINE.fullmatch(line.strip())
        if not match:
            fail(f"{path}: unexpected line '{line}'")
        name, module, cells, area, macros, flops = match.groups()
        units.append((name, module, int(cells), float(area), int(macros), int(flops)))
    if len(units) < 2:
        fail(f"{path}: no units")
    for name, total in (("cells", sum(unit[2] for unit in units)), ("macros", sum(unit[4] for unit in units))):
        if total != counts[name]:
            fail(f"{path}: {name} of the units add up to {total}, not {int(counts[name])}")
    if abs(sum(unit[3] for unit in units) - counts["area"]) > 0.1 * len(units):
        fail(f"{path}: area of the units does not add up to {counts['area']}")

    # the last line is the design's own cells, which may have no endpoint besides its outputs
    print(f"{'unit':<16}{'module':<16}{'cells':>10}{'flops':>8}{'area (um2)':>12}{'macros':>8}{'worst slack':>13}")
    for index, (name, module, cells, area, macros, flops) in enumerate(units):
        ending = [line for line in lines if line["section"] == f"unit:{name}"]
        if not ending and index < len(units) - 1:
            fail(f"{folder / 'paths.rpt'}: no path ending in unit {name}")
        slack = f"{ending[0]['slack']:.1f}" if ending else "-"
        label = name if index < len(units) - 1 else "(top level)"
        print(f"{label:<16}{module:<16}{cells:>10}{flops:>8}{area:>12.1f}{macros:>8}{slack:>13}")
    flops = sum(unit[5] for unit in units)
    print(f"{'total':<32}{int(counts['cells']):>10}{flops:>8}{counts['area']:>12.1f}{int(counts['macros']):>8}")
    paths(folder / "unit_paths.rpt")
    return [unit[0] for unit in units]


def synth(args):
    folder = args.folder
    counts = fields(folder / "counts.rpt", ["cells", "area", "macros"])
    endpoints = fields(folder / "endpoints.rpt", ["worst_slack", "tns", "failing_endpoints",
                                                  "hold_slack", "output_hold_slack"])
    worst = paths(folder / "setup_paths.rpt")
    held = paths(folder / "hold_paths.rpt")
    if abs(held[0][0] - endpoints["hold_slack"]) > 0.5:
        fail("worst hold path slack and worst hold endpoint slack disagree")
    paths(folder / "hold_output_paths.rpt")
    if abs(worst[0][0] - endpoints["worst_slack"]) > 0.5:
        fail("worst path slack and worst endpoint slack disagree")
    lines = path_lines(folder / "paths.rpt")
    overall = section(lines, "worst", folder / "paths.rpt")
    if abs(min(line["slack"] for line in overall) - endpoints["worst_slack"]) > 0.5:
        fail("worst listed path and worst endpoint slack disagree")

    if args.units:
        units = unit_table(folder, counts, lines)
    else:
        print(f"{'cells':<24}{int(counts['cells']):>10}")
        row("area (um2)", counts["area"])
        print(f"{'macros':<24}{int(counts['macros']):>10}")
    print()
    print("slow corner before placement, clock clk_i, times in ps")
    row("worst slack", endpoints["worst_slack"])
    row("total neg. slack", endpoints["tns"])
    print(f"{'failing endpoints':<24}{int(endpoints['failing_endpoints']):>10}")
    print()
    show_paths(sorted(overall, key=lambda line: line["slack"])[:SHOWN_PATHS])
    print()
    print("fast and slow corner hold before placement, ends at registers and macros, within units")
    print("included, which the layout of each unit repairs")
    row("worst hold slack", endpoints["hold_slack"])
    row("worst output hold slack", endpoints["output_hold_slack"])
    print()
    show_paths(sorted(section(lines, "hold", folder / "paths.rpt"), key=lambda line: line["slack"])[:SHOWN_PATHS])
    if args.ports:
        paths(folder / "port_paths.rpt")
        for name in ("inputs", "outputs"):
            print()
            print(f"worst path from the {name}" if name == "inputs" else "worst path to the outputs")
            show_paths(section(lines, name, folder / "paths.rpt"))
    short = 0
    held = 0
    if args.units:
        print()
        short = crossing_pairs(folder, units)
        print()
        held = crossing_hold(folder, units, units[-1])
    if args.combining:
        combining = section(lines, "combining", folder / "paths.rpt")
        paths(folder / "combining_path.rpt")
        print()
        print("combining accumulate path")
        show_paths(combining)

    if args.max_cells is not None and counts["cells"] > args.max_cells:
        fail(f"{int(counts['cells'])} cells, more than the {args.max_cells} a layout run takes")
    # before a layout run the figures are printed only, because placement resizes and buffers
    status = 0
    if endpoints["failing_endpoints"] > 0 and not args.before_layout:
        print("error: setup timing fails at the slow corner", file=sys.stderr)
        status = 2
    # Paths between units are held nowhere else, so the whole build fails on them. The block's
    # outputs and a unit's own paths are repaired in its layout.
    if args.units and held:
        print(f"error: {held} pairs of units have a path with negative hold slack", file=sys.stderr)
        status = 2
    if short:
        print(f"error: {short} pairs of units have a path under {CROSSING_MARGIN:.0f} ps of slack",
              file=sys.stderr)
        status = 2
    return status


def insertion_delay(path):
    text = read(path)
    if text.strip() == "no clock clk_i":
        return None
    block = re.search(r"^rise -> rise\n(.*?)^\s*(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+latency$", text, re.M | re.S)
    if not block:
        fail(f"{path}: no rise latency of clk_i")
    return float(block[2]), float(block[3])


def reference(folder):
    """The port clock's reference pin and its arrival at each corner, or None without a clock."""
    text = read(folder / "reference.rpt").strip()
    if text == "no reference pin":
        return None
    match = re.fullmatch(r"pin (\S+)\nwc (-?\d+\.\d+)\nbc (-?\d+\.\d+)", text)
    if not match:
        fail(f"{folder / 'reference.rpt'}: unexpected contents")
    return match[1], float(match[2]), float(match[3])


def show_tree(folder):
    for corner in ("wc", "bc"):
        low, high = insertion_delay(folder / f"{corner}_latency.rpt")
        print(f"{corner.upper() + ' insertion delay':<24}{low:>10.1f} to {high:.1f}")
    pin = reference(folder)
    if pin is None:
        print(f"{'port clock pin':<24}{'none':>10}")
        return None
    print(f"{'port clock pin':<24}{pin[0]}")
    print(f"{'port clock latency':<24}{pin[1]:>10.1f} (WC), {pin[2]:.1f} (BC)")
    return pin


def tree(folder):
    if insertion_delay(folder / "wc_latency.rpt") is None:
        print("no clock clk_i, so no tree")
        return 0
    print("clock tree before timing repair, clock clk_i, times in ps")
    show_tree(folder)
    return 0


def layout(args):
    folder = args.folder
    if args.tree:
        return tree(folder)
    if args.route_metrics is None or not args.repair_logs:
        fail("a layout summary needs --route-metrics and --repair-logs")
    values = fields(folder / "layout.rpt", LAYOUT_FIELDS)
    metrics = json.loads(read(args.route_metrics))
    if DRC_METRIC not in metrics:
        fail(f"{args.route_metrics}: no {DRC_METRIC}")
    drc = int(metrics[DRC_METRIC])
    for corner in ("wc", "bc"):
        for check in ("setup", "hold"):
            paths(folder / f"{corner}_{check}_paths.rpt")
    unconstrained = read(folder / "unconstrained.rpt")
    repair_stops = []
    for log in args.repair_logs:
        text = read(log)
        repair_stops += [f"{log.name}: {stop}" for stop in REPAIR_STOPS if stop in text]
    arrival = insertion_delay(folder / "wc_latency.rpt")

    print("after detailed routing, clock clk_i, times in ps")
    for name in ("cells", "macros"):
        print(f"{name:<24}{int(values[name]):>10}")
    row("cell area (um2)", values["cell_area"])
    row("core area (um2)", values["core_area"])
    print(f"{'unrouted nets':<24}{int(values['unrouted_nets']):>10}")
    print(f"{'router DRC violations':<24}{drc:>10}")
    for name in LAYOUT_FIELDS[5:13]:
        label = name.replace("_", " ").replace("wc", "WC").replace("bc", "BC")
        row(label, values[name])
    for name in LAYOUT_FIELDS[13:]:
        print(f"{name.replace('_', ' '):<24}{int(values[name]):>10}")
    pin = None
    if arrival is None:
        print(f"{'insertion delay':<24}{'no clock':>10}")
    else:
        pin = show_tree(folder)
    for stop in repair_stops:
        print(f"repair stopped          {stop}")

    errors = []
    if values["unrouted_nets"] > 0:
        errors.append("nets left unrouted")
    if drc > 0:
        errors.append("router DRC violations")
    for name in LAYOUT_FIELDS[5:13]:
        if name.endswith("_slack") and values[name] < 0:
            errors.append(f"negative {name.replace('_', ' ')}")
    if unconstrained.strip():
        errors.append("unconstrained endpoints")
    if repair_stops:
        errors.append("timing repair stopped at its limit")
    if arrival is None:
        if reference(folder) is not None:
            errors.append("a unit without a clock timed against a register clock pin")
    elif pin is None:
        errors.append("ports not timed against the unit's own clock tree")
    for message in errors:
        print(f"error: {message}", file=sys.stderr)
    return 2 if errors else 0


def main():
    parser = argparse.ArgumentParser()
    stages = parser.add_subparsers(dest="stage", required=True)
    before = stages.add_parser("synth")
    before.add_argument("--max-cells", type=int)
    before.add_argument("--before-layout", action="store_true")
    before.add_argument("--combining", action="store_true")
    before.add_argument("--units", action="store_true")
    before.add_argument("--ports", action="store_true")
    before.add_argument("folder", type=Path)
    after = stages.add_parser("layout")
    after.add_argument("--tree", action="store_true")
    after.add_argument("--route-metrics", type=Path)
    after.add_argument("--repair-logs", type=Path, nargs="+")
    after.add_argument("folder", type=Path)
    args = parser.parse_args()

    # exit status 2 tells a timing or layout failure apart from an unreadable report (1)
    sys.exit(synth(args) if args.stage == "synth" else layout(args))


if __name__ == "__main__":
    main()
