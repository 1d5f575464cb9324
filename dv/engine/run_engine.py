#!/usr/bin/env python3
"""Build the srdc_engine testbench, run every case and check it against the model."""

import argparse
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
    parser.add_argument("--build", help="build and run folder (default build/engine, or build/coverage/engine "
                        "with --coverage)")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--cases", nargs="*")
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    args = parser.parse_args()
    if not args.build:
        args.build = os.path.join(ROOT, "build", "coverage" if args.coverage else "", "engine")
    cases = os.path.join(args.build, "cases")
    obj = os.path.join(args.build, "obj")

    gen = [sys.executable, os.path.join(HERE, "gen_engine_cases.py"), cases, "--seed", str(args.seed)]
    if args.cases:
        gen += ["--cases", *args.cases]
    if run(gen) != 0:
        print("case generation failed")
        return 1

    with open(os.path.join(ROOT, "rtl", "srdc_engine.f")) as f:
        sources = [os.path.join(ROOT, line.strip()) for line in f if line.strip()]
    build = [
        "verilator", "--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-I" + os.path.join(ROOT, "rtl"), "--top-module", "srdc_engine_tb",
        "--Mdir", obj, "-o", "srdc_engine_tb", "-j", "2", "-O2",
        *sources, os.path.join(HERE, "srdc_engine_tb.sv"),
    ]
    if args.coverage:
        build[1:1] = ["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    if run(build, stdout=subprocess.DEVNULL) != 0:
        print("testbench build failed")
        return 1

    names = sorted(name[:-5] for name in os.listdir(cases) if name.endswith(".json"))
    if args.cases:
        names = [n for n in names if n in args.cases]
    failed = []
    for index, name in enumerate(names):
        dump = os.path.join(args.build, name + ".dump")
        if os.path.exists(dump):
            os.remove(dump)
        sim = [os.path.join(obj, "srdc_engine_tb"), f"+stim={os.path.join(cases, name + '.stim')}",
               f"+dump={dump}", "+verilator+rand+reset+2", f"+verilator+seed+{args.seed + index + 1}"]
        with open(os.path.join(cases, name + ".json")) as f:
            options = json.load(f)["options"]
        sim += [f"+{key}={options[key]}" for key in ("room_low_pct", "room_span") if key in options]
        if args.coverage:
            sim.append(f"+verilator+coverage+file+{os.path.join(args.build, name + '.dat')}")
        log = os.path.join(args.build, name + ".log")
        with open(log, "w") as f:
            code = run(sim, stdout=f, stderr=subprocess.STDOUT)
        with open(log) as f:
            text = f.read()
        if code != 0 or "%Error" in text or "assertion" in text.lower():
            print(f"{name}: simulation failed, see {log}")
            print(text[-2000:])
            failed.append(name)
            continue
        if run([sys.executable, os.path.join(HERE, "check_engine.py"), os.path.join(cases, name + ".json"), dump]) != 0:
            failed.append(name)

    if not names:
        print("no cases ran")
        return 1
    print(f"srdc_engine: {len(names) - len(failed)} of {len(names)} cases passed"
          + (f", failed: {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
