#!/usr/bin/env python3
"""Take a synthesized or routed srdc_sova netlist out of reset from X in Icarus."""

import argparse
import glob
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="netlist of srdc_sova (the flow's 1_2_yosys.v or 6_final.v)")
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

    os.makedirs(args.build, exist_ok=True)
    image = os.path.join(args.build, "tb_sova_reset.vvp")
    build = ["iverilog", "-g2012", "-o", image, "-I" + os.path.join(ROOT, "rtl"),
             os.path.join(ROOT, "rtl", "srdc_pkg.sv"), os.path.join(HERE, "tb_sova_reset.sv"),
             args.netlist, *macros, *models]
    # The cell models' timing checks draw "sorry" notes that do not matter without SDF
    result = subprocess.run(build, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("Icarus build failed")
        return 1

    result = subprocess.run(["vvp", "-n", image], capture_output=True, text=True, timeout=600)
    print(result.stdout, end="")
    if result.returncode != 0 or "PASS:" not in result.stdout:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
