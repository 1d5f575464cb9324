#!/usr/bin/env python3
"""Gate-level checks of each unit: its netlist from X in Icarus, then in place of its RTL in a top-level test."""

import argparse
import glob
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

import run_reset_x

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "gl"
SYNTH = BUILD / "synth"

# Each unit with its file list
UNITS = {
    "srdc_reassembly": "srdc_detector.f",
    "srdc_out_fifo": "srdc_detector.f",
    "srdc_sector_counters": "srdc_seqregs.f",
    "srdc_eq_ctrl": "srdc_eq2d.f",
    "srdc_eq_bank": "srdc_eq2d.f",
    "srdc_ingress": "srdc_frontend.f",
    "srdc_engine_inbuf": "srdc_detector.f",
    "srdc_elastic_buf": "srdc_eq2d.f",
    "srdc_sova": "srdc_sova.f",
    "srdc_sequencer": "srdc_seqregs.f",
    "srdc_offset_est": "srdc_offset_est.f",
    "srdc_regs": "srdc_seqregs.f",
    "srdc_eq_lms": "srdc_eq2d.f",
    "srdc_timing": "srdc_frontend.f",
    "srdc_eq_fir": "srdc_eq2d.f",
    "srdc_engine": "srdc_engine.f",
}

# The top-level test that exercises each unit: smoke, but for the LMS, which adapts only in the
# lms test, the sector counters, which only tests that pop status records read out, and timing
# recovery, whose average frequency acts only in clocks that an asperity freezes
UNIT_TEST = {"srdc_sector_counters": "slip:27", "srdc_eq_lms": "lms:25", "srdc_timing": "asperity_relock_all:27"}

# Parameters that a unit's instances set, with the values its netlist was synthesized for (the
# defaults). The netlist declares them so that the instance still elaborates, and stops if an
# instance asks for other values.
UNIT_PARAMETERS = {"srdc_engine_inbuf": {"HdrDepth": 4, "LoadW": 16}}

# Units that share one build of the top, each build with the tests of its units. One top build
# takes ten minutes or more, so the small units go in together. The counters run under the RTL
# sequencer, because the sequencer's netlist holds its own copy of them.
BUILDS = [
    ["srdc_reassembly", "srdc_out_fifo", "srdc_sector_counters", "srdc_eq_ctrl", "srdc_eq_bank", "srdc_ingress",
     "srdc_engine_inbuf", "srdc_elastic_buf", "srdc_sova", "srdc_offset_est", "srdc_regs", "srdc_eq_lms"],
    ["srdc_sequencer", "srdc_timing"],
    ["srdc_eq_fir"],
    ["srdc_engine"],
]

# A Verilator build of the top with a unit netlist is stopped past this resident size, because the
# layout jobs beside it hold most of the machine
MEMORY_LIMIT = 6 << 30
SIM_TIMEOUT = 7200


def synthesize(top, filelist, cores):
    """The flow's synthesis step for one unit, as make synth runs it."""
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return None, "FLOW_HOME is not set"
    SYNTH.mkdir(parents=True, exist_ok=True)
    log = SYNTH / f"{top}.log"
    command = ["make", "-C", str(SYNTH), "-f", os.path.join(flow, "Makefile"),
               f"DESIGN_CONFIG={ROOT / 'syn' / 'config.mk'}", f"NUM_CORES={cores}",
               f"SRDC_FILELIST={filelist}", f"SRDC_TOP={top}", "synth"]
    env = dict(os.environ, TERM="xterm")
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=env)
    netlist = SYNTH / "results" / "asap7" / top / "base" / "1_2_yosys.v"
    if result.returncode != 0 or not netlist.exists():
        return None, f"synthesis failed, see {log.relative_to(ROOT)}"
    return netlist, ""


def cell_count(top):
    """Cells of the whole unit, macros included, from the last total of the synthesis report."""
    report = SYNTH / "reports" / "asap7" / top / "base" / "synth_stat.txt"
    if not report.exists():
        return None
    totals = re.findall(r"^\s*(\d+)\s+\S+\s+cells$", report.read_text(), re.MULTILINE)
    return int(totals[-1]) if totals else None


def flatten(top, netlist, folder):
    """The unit netlist as one module of plain gates for Verilator, with the cells' functions
    read from the Liberty files and the RAM macros left as instances of their models."""
    flow = os.environ["FLOW_HOME"]
    libraries = sorted(glob.glob(os.path.join(flow, "platforms", "asap7", "lib", "NLDM", "*RVT_SS*.lib*")))
    macros = sorted(glob.glob(os.path.join(flow, "platforms", "asap7", "lib", "NLDM", "fake*.lib")))
    if not libraries:
        return None, "no ASAP7 Liberty files"
    flat = folder / f"{top}_gates.v"
    if flat.exists() and flat.stat().st_mtime > max(netlist.stat().st_mtime, pathlib.Path(__file__).stat().st_mtime):
        return flat, ""
    script = [f"read_liberty -ignore_miss_func {path}" for path in libraries]
    script += [f"read_liberty -lib {path}" for path in macros]
    # The flow keeps each large submodule as its own module, which flatten would otherwise leave.
    # Dropping the nets that only alias a cell pin, and the cells' unused internal states, takes
    # two thirds of the statements out of what Verilator has to hold.
    script += [f"read_verilog {netlist}", f"hierarchy -top {top}", "setattr -mod -unset keep_hierarchy",
               "flatten", "opt_clean -purge", f"write_verilog -noattr {flat}"]
    log = folder / "flatten.log"
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", "; ".join(script)],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not flat.exists():
        return None, f"flattening failed, see {log.relative_to(ROOT)}"

    # A unit with several instances, such as the engine, stays one module in Verilator rather than
    # a copy inlined per instance
    text = flat.read_text()
    header = re.search(rf"^module {re.escape(top)}\(.*?\);\n", text, re.MULTILINE | re.DOTALL)
    if not header:
        return None, f"no module {top} in {flat.relative_to(ROOT)}"
    declared = "  /*verilator no_inline_module*/\n"
    parameters = UNIT_PARAMETERS.get(top, {})
    if parameters:
        declared += "".join(f"  parameter int unsigned {name} = {value};\n" for name, value in parameters.items())
        differs = " || ".join(f"{name} != {value}" for name, value in parameters.items())
        declared += (f"  initial if ({differs}) $fatal(1, \"{top} netlist was synthesized for "
                     f"{', '.join(f'{name} {value}' for name, value in parameters.items())}\");\n")
    flat.write_text(text[:header.end()] + declared + text[header.end():])
    return flat, ""


def gate_filelist(flats, folder):
    """The top's file list with each unit's own source replaced by its netlist, and the macro models."""
    listed = (ROOT / "rtl" / "srdc.f").read_text().split()
    sources = {f"rtl/{top}.sv" for top in flats}
    missing = sources - set(listed)
    if missing:
        return None, f"{', '.join(sorted(missing))} not in rtl/srdc.f"
    lines = ["+define+SRDC_GATE_LEVEL"]
    lines += [str(ROOT / path) for path in listed if path not in sources]
    lines += sorted(glob.glob(str(ROOT / "syn" / "fake*.sv"))) + [str(flat) for flat in flats.values()]
    path = folder / "srdc_gate.f"
    path.write_text("\n".join(lines) + "\n")
    return path, ""


def group_memory(group):
    """Resident bytes of every process in a process group."""
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            if int(fields[2]) == group:
                total += int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
        except (OSError, IndexError, ValueError):
            continue
    return total


def run_watched(command, log, limit):
    """Run a command in its own process group, stopping it past the memory limit. Returns the
    exit code (None when stopped), the peak resident size of the group and the seconds taken."""
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        peak = 0
        while process.poll() is None:
            peak = max(peak, group_memory(process.pid))
            if peak > limit:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None, peak, time.monotonic() - start
            time.sleep(0.5)
    return process.returncode, peak, time.monotonic() - start


def top_tests(flats, tests, folder, jobs):
    """Run the top-level tests with the unit netlists in place, each judged as the RTL run is, and
    return a result and a description by test."""
    filelist, problem = gate_filelist(flats, folder)
    if filelist is None:
        return {test: (False, problem) for test in tests}
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), *tests, "--filelist", str(filelist),
               "--build-dir", str(folder / "top"), "-j", str(jobs), "--timeout", str(SIM_TIMEOUT), "--split-build"]
    log = folder / "top.log"
    code, peak, seconds = run_watched(command, log, MEMORY_LIMIT)
    memory = f"peak {peak / 2**30:.1f} GB"
    if code is None:
        return {test: (False, f"not run, the build stopped at {memory}, over the {MEMORY_LIMIT >> 30} GB limit")
                for test in tests}
    text = log.read_text()
    results = {}
    for test in tests:
        name, seed = test.split(":")
        line = next((l for l in text.splitlines()
                     if l.startswith(("PASS ", "FAIL ", "KNOWN ISSUE ")) and f" {name} seed {seed}:" in l), None)
        if line is None:
            tail = text.strip().splitlines()[-2:]
            results[test] = (False, f"no result ({'; '.join(tail)}), {memory}")
            continue
        run = folder / "top" / "tests" / f"{name}_{seed}"
        exact = (run / "out.txt").exists() and (run / "expected.txt").exists() and \
            (run / "out.txt").read_bytes() == (run / "expected.txt").read_bytes()
        simulated = re.search(r"\((\d+) s\)$", line)
        verdict = line.split()[0]
        results[test] = (verdict == "PASS" and exact,
                         f"{verdict.lower()}, {'bit-exact' if exact else 'not bit-exact'} with the model, "
                         f"simulation {simulated.group(1) if simulated else '?'} s; build and every test of "
                         f"the build {seconds:.0f} s, {memory}")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units to check (default: every unit)")
    parser.add_argument("--cores", type=int, default=2, help="cores for synthesis")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--reset-only", action="store_true", help="skip the top-level tests")
    args = parser.parse_args()

    unknown = set(args.units) - set(UNITS)
    if unknown:
        print(f"no such unit: {', '.join(sorted(unknown))}")
        return 1
    chosen = set(args.units or UNITS)

    failed = 0
    for members in BUILDS:
        members = [top for top in members if top in chosen]
        if not members:
            continue
        folder = BUILD / ("top_" + "_".join(top.removeprefix("srdc_") for top in members))
        folder.mkdir(parents=True, exist_ok=True)

        # Synthesis and the reset check of each unit
        outcome = {}
        flats = {}
        for top in members:
            start = time.monotonic()
            netlist, problem = synthesize(top, UNITS[top], args.cores)
            cells = cell_count(top) if netlist else None
            if netlist is None or cells is None:
                outcome[top] = (cells, (False, problem or "no cell count in the synthesis report"))
                continue
            print(f"{top}: {cells} cells, synthesis {time.monotonic() - start:.0f} s", flush=True)
            outcome[top] = (cells, run_reset_x.check(top, str(netlist), str(BUILD / top / "reset")))
            flat, problem = flatten(top, netlist, BUILD / top) if not args.reset_only else (None, "")
            if flat:
                flats[top] = flat
            elif problem:
                outcome[top] = (cells, (False, problem))

        # One top build with every unit netlist of the group in place
        tests = sorted({UNIT_TEST.get(top, "smoke:1") for top in members})
        if args.reset_only:
            results = {test: (True, "not run (--reset-only)") for test in tests}
        elif len(flats) < len(members):
            results = {test: (False, "not run, a unit of the build has no netlist") for test in tests}
        else:
            results = top_tests(flats, tests, folder, args.jobs)

        for top in members:
            cells, reset = outcome[top]
            test = UNIT_TEST.get(top, "smoke:1")
            reset_line = next((l for l in reset[1].splitlines() if l.startswith(("PASS", "FAIL"))),
                              (reset[1].strip().splitlines() or ["no output"])[-1])
            ok = reset[0] and results[test][0]
            failed += not ok
            others = f", with {', '.join(t for t in members if t != top)} also in place" if len(members) > 1 else ""
            print(f"{'PASS' if ok else 'FAIL'} {top}: {cells} cells; reset from X: {reset_line}; "
                  f"{test.replace(':', ' seed ')}: {results[test][1]}{others}", flush=True)

    print(f"{len(chosen) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
