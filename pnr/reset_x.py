#!/usr/bin/env python3
"""Checks that a synthesized unit, started from X in Icarus, leaves reset with its control outputs known.

reset_x.py <netlist> <unit> <work folder> <model files...>
Every input other than clk and rst_n is held at zero. Control outputs are the one-bit outputs
and every output whose name ends in valid or ready. A tlast is stream payload, so it is checked
only while its tvalid is not low.
"""
import re
import subprocess
import sys
from pathlib import Path

RESET_CYCLES = 4
CHECK_CYCLES = 16

netlist, unit, work = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
models = sys.argv[4:]
text = netlist.read_text()
header = re.search(rf"^module {unit}\(.*?\n(.*?)^endmodule", text, re.S | re.M)
if not header:
    sys.exit(f"no module {unit} in {netlist}")
ports = re.findall(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\w+);", header.group(1), re.M)
if not ports:
    sys.exit(f"no ports on {unit}")

lines = ["`timescale 1ps/1ps", "module jfh_reset_x_tb;"]
for direction, width, name in ports:
    kind = "reg" if direction == "input" else "wire"
    lines.append(f"  {kind} {width or ''} {name};")
control = [n for d, w, n in ports if d == "output" and (not w or re.search(r"(valid|ready)$", n))]
outputs = {n for d, _, n in ports if d == "output"}
if not control:
    sys.exit(f"no control outputs on {unit}")
connections = ",\n".join(f"    .{n}({n})" for _, _, n in ports)
lines.append(f"  {unit} dut (\n{connections}\n  );")
lines.append("  always #1280 clk = ~clk;")
lines.append("  integer unknown = 0;")
lines.append("  initial begin")
for direction, _, name in ports:
    if direction == "input" and name != "clk":
        lines.append(f"    {name} = 0;")
lines.append("    clk = 0;")
lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
lines.append("    #100 rst_n = 1;")
lines.append(f"    repeat ({CHECK_CYCLES}) begin")
lines.append("      @(negedge clk);")
for name in control:
    qualifier = re.sub(r"tlast$", "tvalid", name)
    condition = f"{qualifier} !== 1'b0 && " if qualifier != name and qualifier in outputs else ""
    lines.append(f'      if ({condition}^{name} === 1\'bx) begin unknown++; $display("unknown {name} at %0t", $time); end')
lines.append("    end")
lines.append(f'    $display("{len(control)} control outputs, %0d unknown samples", unknown);')
lines.append('    if (unknown == 0) $display("reset from X passed"); else $display("reset from X failed");')
lines.append("    $finish;")
lines.append("  end")
lines.append("endmodule")

work.mkdir(parents=True, exist_ok=True)
bench = work / "jfh_reset_x_tb.sv"
bench.write_text("\n".join(lines) + "\n")
binary = work / "reset_x.vvp"
subprocess.run(["iverilog", "-g2012", "-o", str(binary), "-s", "jfh_reset_x_tb", str(bench), str(netlist), *models], check=True)
run = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True)
print(run.stdout, end="")
sys.exit(0 if run.returncode == 0 and "reset from X passed" in run.stdout else 1)
