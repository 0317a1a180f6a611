#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CLOCK_HALF_NS = 1.111


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(1)


def flow_home():
    home = os.environ.get("FLOW_HOME")
    if not home:
        fail("FLOW_HOME is not set, so the ASAP7 cell models cannot be read")
    return Path(home) / "platforms" / "asap7"


def ports(netlist, top):
    text = netlist.read_text()
    body = re.search(rf"^module {top}\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    if not body:
        fail(f"{netlist}: no module {top}")
    order = [name.strip() for name in body[1].split(",")]
    widths = {}
    for direction, msb, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body[2], re.M
    ):
        widths[name] = (direction, int(msb) + 1 if msb else 1)
    missing = [name for name in order if name not in widths]
    if missing:
        fail(f"{netlist}: no direction for {', '.join(missing)}")
    return [(name, *widths[name]) for name in order]


def run(command, log):
    with open(log, "w") as file:
        status = subprocess.run(command, stdout=file, stderr=subprocess.STDOUT).returncode
    if status != 0:
        fail(f"{command[0]} failed, see {log}")


# Icarus run of the netlist with the ASAP7 cell models. Every flop starts unknown, single-bit
# inputs are held low and wider inputs stay unknown except those named in --known, which come
# from reset registers at the top level. After reset every bit of every output must be known,
# except the outputs named in --payload, which travel with data and are read only under a valid.
def reset_check(args):
    platform = flow_home()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    port_list = ports(args.netlist, args.top)
    for name in args.known + args.payload:
        if name not in [port[0] for port in port_list]:
            fail(f"{args.top} has no port {name}")

    lines = ["`timescale 1ns/1ps", "module tb_gates_reset;"]
    checked = []
    for name, direction, width in port_list:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
        if direction == "output" and name not in args.payload:
            checked.append(name)
    if not checked:
        fail(f"{args.top} has no output to check")
    connections = ",\n".join(f"      .{name}({name})" for name, _, _ in port_list)
    lines += [f"  {args.top} dut (\n{connections}\n  );", "", "  integer errors = 0;", ""]
    lines.append("  initial begin")
    for name, direction, width in port_list:
        if direction != "input" or name in ("clk_i", "rst_ni"):
            continue
        value = "'0" if width == 1 or name in args.known else "'x"
        lines.append(f"    {name} = {value};")
    lines += [
        "    clk_i = 1'b0;",
        "    rst_ni = 1'b1;",
        f"    repeat (2) #{CLOCK_HALF_NS} clk_i = ~clk_i;",
        "    rst_ni = 1'b0;",
        f"    repeat (8) #{CLOCK_HALF_NS} clk_i = ~clk_i;",
        "    rst_ni = 1'b1;",
        "    repeat (8) begin",
        f"      repeat (2) #{CLOCK_HALF_NS} clk_i = ~clk_i;",
    ]
    for name in checked:
        lines += [
            f"      if (^{name} === 1'bx) begin",
            f'        $display("unknown after reset: {name}");',
            "        errors = errors + 1;",
            "      end",
        ]
    lines += [
        "    end",
        '    if (errors == 0) $display("TEST PASSED %0d outputs known", ' + f"{len(checked)});",
        '    else $display("TEST FAILED %0d unknown samples", errors);',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    tb = out / "tb_gates_reset.v"
    tb.write_text("\n".join(lines) + "\n")

    models = sorted((platform / "verilog" / "stdcell").glob("asap7sc7p5t_*.v"))
    models.append(platform / "verilog" / "stdcell" / "empty.v")
    binary = out / "tb_gates_reset.vvp"
    run(
        ["iverilog", "-g2012", "-o", str(binary), str(tb), str(args.netlist)]
        + [str(model) for model in models]
        + [str(model) for model in args.macro_models],
        out / "iverilog.log",
    )
    log = out / "reset.log"
    run(["vvp", "-n", str(binary)], log)
    text = log.read_text()
    print(text, end="")
    if not re.search(r"^TEST PASSED", text, re.M) or "TEST FAILED" in text:
        sys.exit(2)


# Netlist for Verilator. Yosys maps every cell to its liberty function, because Verilator does
# not run the sequential UDPs of the cell models. The netlist sits under a copy of the unit's own
# module header, so that al1_top passes its parameters as before and the testbench can read the
# typed fields of the unit's ports.
def sim_netlist(args):
    platform = flow_home()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    libs = sorted((platform / "lib" / "NLDM").glob("asap7sc7p5t_*_RVT_SS_*.lib*"))
    if not libs:
        fail("no ASAP7 slow-corner liberty files found")
    script = [f"read_liberty -ignore_miss_func {lib}" for lib in libs]
    script += [f"read_liberty -lib {lib}" for lib in args.macro_libs]
    script += [
        f"read_verilog {args.netlist}",
        f"hierarchy -top {args.top}",
        "flatten",
        "opt_clean",
        f"write_verilog -noattr {out / 'netlist.v'}",
    ]
    run(["yosys", "-q", "-p", "; ".join(script)], out / "yosys.log")

    text = (out / "netlist.v").read_text()
    text, count = re.subn(rf"^module {args.top}\(", f"module {args.top}_gates(", text, count=1,
                          flags=re.M)
    if count != 1:
        fail(f"no module {args.top} in the mapped netlist")
    (out / "netlist.v").write_text(text)
    rtl = (ROOT / "rtl" / f"{args.top}.sv").read_text()
    header = re.search(rf"^module {args.top}\b.*?^\);", rtl, re.S | re.M)
    if not header:
        fail(f"no module header in rtl/{args.top}.sv")
    connections = ",\n".join(
        f"      .{name}({name})" for name, _, _ in ports(out / "netlist.v", f"{args.top}_gates")
    )
    wrapper = f"\n{header[0]}\n\n  {args.top}_gates u_gates (\n{connections}\n  );\n\nendmodule\n"
    (out / "netlist.v").write_text(text + wrapper)

    # file list of the large build with the netlist in place of the unit and without the cover
    # points, which read signals inside the units
    lines = ["+define+AL1_GATES"]
    for line in (ROOT / "dv" / "sim_large.f").read_text().splitlines():
        if line.strip() == "dv/tb/tb_cover.sv":
            continue
        if line.strip() == "-f rtl/al1_large.f":
            for rtl_line in (ROOT / "rtl" / "al1_large.f").read_text().splitlines():
                lines.append(str(out / "netlist.v") if rtl_line.strip() == f"rtl/{args.top}.sv"
                             else rtl_line)
        else:
            lines.append(line)
    if str(out / "netlist.v") not in lines:
        fail(f"rtl/{args.top}.sv is not in the large build's file list")
    (out / "sim.f").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    steps = parser.add_subparsers(dest="step", required=True)
    reset = steps.add_parser("reset")
    reset.add_argument("--known", nargs="*", default=[])
    reset.add_argument("--payload", nargs="*", default=[])
    reset.add_argument("--macro-models", nargs="*", type=Path, default=[])
    simulate = steps.add_parser("netlist")
    simulate.add_argument("--macro-libs", nargs="*", type=Path, default=[])
    for step in (reset, simulate):
        step.add_argument("--netlist", type=Path, required=True)
        step.add_argument("--top", required=True)
        step.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    reset_check(args) if args.step == "reset" else sim_netlist(args)


if __name__ == "__main__":
    main()
