#!/usr/bin/env python3
"""Take a synthesized or routed block netlist out of reset from X in Icarus."""

import argparse
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))

RESET_CYCLES = 4
IDLE_CYCLES = 200

# Control outputs of each block, and data outputs that must be known while a
# control output is high
BLOCKS = {
    "srdc_sova": {
        "control": ["ob_blk_done_o", "overrun_o"],
        "qualified": {"ob_blk_done_o": ["ob_blk_ncol_o", "ob_blk_seg_last_o"]},
    },
    "srdc_ingress": {
        "control": ["mark_o"],
        "qualified": {},
    },
    "srdc_out_fifo": {
        "control": ["close_ready_o", "m_axis_tvalid_o", "sector_done_o", "overflow_cols_o", "flush_ack_o"],
        "qualified": {"m_axis_tvalid_o": ["m_axis_tlast_o", "m_axis_tkeep_o", "m_axis_tuser_o"],
                      "sector_done_o": ["sector_done_info_o"]},
    },
}


def ports(netlist, top):
    """Direction, width and name of each port of the top module."""
    text = open(netlist).read()
    start = re.search(rf"^module {re.escape(top)}\s*\(", text, re.MULTILINE)
    if not start:
        raise ValueError(f"no module {top} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    found = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", body,
                             re.MULTILINE):
        direction, msb, lsb, name = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        found.append((direction, width, name))
    return found


def testbench(top, port_list, block):
    names = {name for _, _, name in port_list}
    for name in block["control"] + [n for group in block["qualified"].values() for n in group]:
        if name not in names:
            raise ValueError(f"{top} has no port {name}")
    lines = ["`timescale 1ns / 1ps", f"module tb_{top}_reset;", "  logic clk = 1'b0;", "  logic rst_n;",
             "  int unsigned errors = 0;", ""]
    for direction, width, name in port_list:
        if name in ("clk_i", "rst_ni"):
            continue
        if direction == "input":
            lines.append(f"  wire [{width - 1}:0] {name} = '0;")
        else:
            lines.append(f"  wire [{width - 1}:0] {name};")
    lines += ["", "  always #0.833 clk = ~clk;", "", f"  {top} u_dut ("]
    connections = []
    for _, _, name in port_list:
        signal = {"clk_i": "clk", "rst_ni": "rst_n"}.get(name, name)
        connections.append(f"      .{name}({signal})")
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

    # Icarus misreads $isunknown of a concatenation, so a reduction finds the X
    checks = [f"(^{{{', '.join(block['control'])}}}) === 1'bx"]
    for valid, data in block["qualified"].items():
        checks.append(f"({valid} !== '0 && (^{{{', '.join(data)}}}) === 1'bx)")
    shown = " ".join(f"{name}=%b" for name in block["control"])
    lines += [
        "  task automatic check(input string phase);",
        f"    if ({' || '.join(checks)}) begin",
        "      errors++;",
        "      if (errors <= 5) begin",
        f"        $display(\"%s: unknown control output {shown}\", phase, {', '.join(block['control'])});",
        "      end",
        "    end",
        "  endtask",
        "",
        "  initial begin",
        "    rst_n = 1'b0;",
        f"    repeat ({RESET_CYCLES}) @(posedge clk);",
        "    #0.4 check(\"reset\");",
        "    @(posedge clk);",
        "    #0.1 rst_n = 1'b1;",
        f"    repeat ({IDLE_CYCLES}) begin",
        "      @(posedge clk);",
        "      #0.4 check(\"idle\");",
        "    end",
        "    if (errors == 0) begin",
        f"      $display(\"PASS: {top} control outputs known in reset and for {IDLE_CYCLES} clocks after it\");",
        "    end else begin",
        "      $display(\"FAIL: %0d checks saw unknown control outputs\", errors);",
        "    end",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top", choices=sorted(BLOCKS))
    parser.add_argument("netlist", help="the flow's 1_2_yosys.v or 6_final.v of the block")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "gl"))
    args = parser.parse_args()

    flow = os.environ.get("FLOW_HOME")
    if not flow:
        print("FLOW_HOME is not set")
        return 1
    cells = os.path.join(flow, "platforms", "asap7", "verilog", "stdcell")
    models = sorted(glob.glob(os.path.join(cells, "*RVT*.v"))) + [os.path.join(cells, "empty.v")]
    macros = sorted(glob.glob(os.path.join(ROOT, "syn", "fake*.sv")))
    for path in [args.netlist, *models]:
        if not os.path.isfile(path):
            print(f"{path} is missing")
            return 1

    build = os.path.join(args.build, args.top)
    os.makedirs(build, exist_ok=True)
    bench = os.path.join(build, f"tb_{args.top}_reset.sv")
    with open(bench, "w") as f:
        f.write(testbench(args.top, ports(args.netlist, args.top), BLOCKS[args.top]))

    image = os.path.join(build, "tb.vvp")
    result = subprocess.run(["iverilog", "-g2012", "-o", image, bench, args.netlist, *macros, *models],
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("Icarus build failed")
        return 1
    result = subprocess.run(["vvp", "-n", image], capture_output=True, text=True, timeout=900)
    print(result.stdout, end="")
    if result.returncode != 0 or "PASS:" not in result.stdout:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
