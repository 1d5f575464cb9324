#!/usr/bin/env python3
"""Build the srdc_sova testbench, run every case and check it against the model."""

import argparse
import glob
import json
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))


def run(command, **kwargs):
    print("+", " ".join(command), flush=True)
    return subprocess.run(command, **kwargs).returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", help="build and run folder (default build/sova, or build/coverage/sova "
                        "with --coverage)")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    parser.add_argument("--macros", action="store_true",
                        help="build the RAM wrappers from the ASAP7 macro models of syn/, as synthesis does")
    parser.add_argument("--netlist", help="run a synthesized srdc_sova netlist with the ASAP7 cell models "
                        "of FLOW_HOME instead of the RTL")
    args = parser.parse_args()
    if not args.build:
        name = "sova_netlist" if args.netlist else "sova_macros" if args.macros else "sova"
        args.build = os.path.join(ROOT, "build", "coverage" if args.coverage else "", name)
    cases = os.path.join(args.build, "cases")
    obj = os.path.join(args.build, "obj")

    generate = [sys.executable, os.path.join(HERE, "gen_sova_cases.py"), cases, "--seed", str(args.seed)]
    if run(generate) != 0:
        print("case generation failed")
        return 1

    with open(os.path.join(ROOT, "rtl", "srdc_sova.f")) as f:
        sources = [os.path.join(ROOT, line.strip()) for line in f if line.strip()]
    build = [
        "verilator", "--binary", "--assert", "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-I" + os.path.join(ROOT, "rtl"), "--top-module", "tb_srdc_sova",
        "--Mdir", obj, "-o", "tb_srdc_sova", "-j", "2",
        *sources, os.path.join(HERE, "tb_srdc_sova.sv"),
    ]
    if args.macros or args.netlist:
        models = sorted(glob.glob(os.path.join(ROOT, "syn", "fake*.sv")))
        if not models:
            print("no macro models in syn/")
            return 1
        build[-1:-1] = models
        build.append("-DSRDC_ASAP7_MACROS")
    if args.netlist:
        # The netlist replaces every RTL file but the package the testbench imports
        flow = os.environ.get("FLOW_HOME", "")
        cells = os.path.join(flow, "platforms", "asap7", "verilog", "stdcell")
        cell_models = sorted(glob.glob(os.path.join(cells, "*RVT*.v"))) + [os.path.join(cells, "empty.v")]
        for path in [args.netlist, *cell_models]:
            if not os.path.isfile(path):
                print(f"{path} is missing")
                return 1
        rtl = set(sources[1:])
        build = [item for item in build if item not in rtl]
        build[-1:-1] = [args.netlist, *cell_models]
    if args.coverage:
        build[1:1] = ["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    if run(build, stdout=subprocess.DEVNULL) != 0:
        print("testbench build failed")
        return 1

    failed = []
    names = sorted(name[:-5] for name in os.listdir(cases) if name.endswith(".json"))
    for index, name in enumerate(names):
        with open(os.path.join(cases, name + ".json")) as f:
            case = json.load(f)
        out = os.path.join(args.build, name + ".out")
        if os.path.exists(out):
            os.remove(out)
        sim = [
            os.path.join(obj, "tb_srdc_sova"),
            f"+steps={os.path.join(cases, name + '.steps')}",
            f"+out={out}",
            f"+seed={args.seed + index}",
            "+verilator+rand+reset+2",
            f"+verilator+seed+{args.seed + index + 1}",
            f"+max_stall={case['max_stall']}",
        ]
        if args.coverage:
            sim.append(f"+verilator+coverage+file+{os.path.join(args.build, name + '.dat')}")
        if case.get("hold_reader"):
            sim.append("+hold_reader")
        if case.get("hold_clocks"):
            sim.append(f"+hold_clocks={case['hold_clocks']}")
        if case.get("honour_room"):
            sim.append("+honour_room")
        if run(sim) != 0:
            failed.append(name)
            continue
        check = [sys.executable, os.path.join(HERE, "check_sova.py"), os.path.join(cases, name + ".json"), out]
        if run(check) != 0:
            failed.append(name)

    if not names:
        print("no cases ran")
        return 1
    summary = f"srdc_sova: {len(names) - len(failed)} of {len(names)} cases passed"
    print(summary + (f", failed: {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
