#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the tree and run the test named for it."""

import argparse
import glob
import itertools
import os
import queue
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

from draw import ROOT, UNITS, lint, read_table, write_table
from equiv.prove import PROOFS

sys.path.insert(0, os.path.join(ROOT, "dv"))
from jobserver import SLOTS  # noqa: E402

BUILD = os.path.join(ROOT, "build", "mutants")
SNAPSHOT = os.path.join(BUILD, "tree")
JOBS = 3
MAX_WAIVED = 2
# Survivors listed as known issues, with the reason. They do not fail the run but stay survivors in the
# table.
KNOWN_SURVIVORS = {}
# A row marked proved survives by design: dv/mutants/equiv/prove.py proves it equivalent, and make formal
# runs that proof. Such a row is not a waiver and does not count against MAX_WAIVED.
SURVIVING_STATUS = ("waived", "proved")
MAX_BYTES = 2 << 30
POLL = 2

# Testbench executables, which exist only when the test's own build went through
BINARIES = {
    "sova": "build/sova/obj/tb_srdc_sova",
    "detector": "build/detector/*/obj/Vtb",
    "engine": "build/engine/obj/srdc_engine_tb",
    "eq2d": "build/eq/obj/tb_eq",
    "lms": "build/eq/obj/tb_eq",
    "seqregs": "build/seqregs/obj/srdc_seqregs_tb",
    "frontend": "build/frontend/obj/Vtb",
    "sequencer": "build/seqregs/obj/srdc_seqregs_tb",
    "outpath": "build/detector/*/obj/Vtb",
    "eqctrl": "build/eq/obj/tb_eq",
    "timing": "build/frontend/obj/Vtb",
    "loop": "build/frontend/obj/Vtb",
    "offset": "build/offset/obj/Vtb",
}
BUILD_FAILED = ("build failed", "build of ")


def copy_tree(source, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    shutil.copytree(source, dest, ignore=lambda d, names: [n for n in ("build", ".git") if d == source and n in names])


def tree_size(path):
    total = 0
    for folder, _, names in os.walk(path):
        for name in names:
            try:
                total += os.path.getsize(os.path.join(folder, name))
            except OSError:
                pass
    return total


def run_test(row, dest, timeout):
    """Run the row's test in dest and classify the outcome."""
    log_path = os.path.join(dest, "mutant.log")
    limit = None
    with SLOTS.slot(), open(log_path, "w") as log:
        start = time.time()
        # Runs that outlast the clock or flood the disk are stopped, and neither counts as a kill
        child = subprocess.Popen(shlex.split(row["test"]), cwd=dest, stdout=log, stderr=subprocess.STDOUT,
                                 start_new_session=True)
        while child.poll() is None:
            time.sleep(POLL)
            if time.time() - start > timeout:
                limit = "timed out"
            elif tree_size(dest) > MAX_BYTES:
                limit = "runaway"
            if limit:
                os.killpg(child.pid, signal.SIGKILL)
                child.wait()
        code = child.returncode
    if limit:
        return limit, time.time() - start
    with open(log_path, errors="replace") as f:
        text = f.read()
    built = glob.glob(os.path.join(dest, BINARIES[row["unit"]])) and not any(m in text for m in BUILD_FAILED)
    if not built:
        return "not built", time.time() - start
    return ("survived" if code == 0 else "killed"), time.time() - start


def run_baseline(index, row, timeout):
    dest = os.path.join(BUILD, f"baseline{index}")
    copy_tree(SNAPSHOT, dest)
    result, seconds = run_test(row, dest, timeout)
    shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
    return {"survived": "passes", "killed": "fails"}.get(result, result), seconds


def run_mutant(row, timeout, keep):
    dest = os.path.join(BUILD, row["id"])
    copy_tree(SNAPSHOT, dest)
    path = os.path.join(dest, row["file"])
    with open(path) as f:
        lines = f.read().split("\n")

    # The recorded line, or else the nearest line that still carries the old text
    recorded = int(row["line"])
    matches = sorted((abs(i + 1 - recorded), i + 1) for i, text in enumerate(lines) if text.strip() == row["old"])
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        return "line gone", 0.0
    number = matches[0][1]
    if number != recorded:
        print(f"{row['id']}: {row['file']}:{recorded} has moved to line {number}", flush=True)
        row["line"] = str(number)
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as f:
        f.write("\n".join(lines))

    with SLOTS.slot():
        built = lint(dest, row["unit"])
    if not built:
        return "not built", 0.0
    result = run_test(row, dest, timeout)
    if not keep:
        shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
    return result


def run_all(chosen, jobs, timeout, keep, baseline):
    """Run each test on the plain tree, then each mutant of a test that passed there, on jobs
    workers. Mutants of the slowest baselines go first, so that no long run is left for the end."""
    tests = {}
    for row in chosen:
        tests.setdefault(row["test"], []).append(row)
    tasks = queue.PriorityQueue()
    done = queue.Queue()
    order = itertools.count()
    if baseline:
        # Tests with the most mutants waiting on them go first
        for index, (test, rows) in enumerate(tests.items()):
            tasks.put(((0, -len(rows)), next(order), "baseline", (index, rows[0])))
    else:
        for row in chosen:
            tasks.put(((1, 0), next(order), "mutant", row))

    def work():
        while True:
            _, _, kind, item = tasks.get()
            if kind is None:
                return
            try:
                if kind == "baseline":
                    result = run_baseline(*item, timeout)
                else:
                    result = run_mutant(item, timeout, keep)
            except Exception as error:  # a crash in the runner is reported like any other result
                result = (f"runner error: {error}", 0.0)
            done.put((kind, item, result))

    workers = [threading.Thread(target=work, daemon=True) for _ in range(jobs)]
    for worker in workers:
        worker.start()
    results = {}
    while len(results) < len(chosen):
        kind, item, (result, seconds) = done.get()
        if kind == "baseline":
            row = item[1]
            print(f"baseline {result:10s} {seconds:6.0f} s  {row['test']}", flush=True)
            for mutant in tests[row["test"]]:
                if result == "passes":
                    tasks.put(((1, -seconds), next(order), "mutant", mutant))
                else:
                    results[mutant["id"]] = ("baseline fails", 0.0)
            continue
        results[item["id"]] = (result, seconds)
        print(f"{item['id']} {result:10s} {seconds:6.0f} s  {item['file']}:{item['line']}  {item['new']}", flush=True)
    for worker in workers:
        tasks.put(((2, 0), next(order), None, None))
    for worker in workers:
        worker.join()
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=JOBS,
                        help=f"parallel runs (default {JOBS}); under make -jN they also share make's N")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--timeout", type=float, default=600, help="wall-clock limit of one run in seconds")
    parser.add_argument("--keep", action="store_true", help="keep the build output of each mutant copy")
    parser.add_argument("--no-baseline", action="store_true", help="skip the run of each test on the plain tree")
    args = parser.parse_args()
    jobs = max(1, args.jobs)

    rows = read_table()
    waived = [r for r in rows if r["status"] == "waived"]
    problems = []
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows are waived, at most {MAX_WAIVED} may be")
    problems += [f"{r['id']}: waived without a reason" for r in waived if r["reason"] in ("", "-")]
    problems += [f"{r['id']}: unknown status {r['status']}" for r in rows
                 if r["status"] not in ("enabled", "waived", "proved", "waiting")]
    problems += [f"{r['id']}: marked proved but has no proof in dv/mutants/equiv/prove.py" for r in rows
                 if r["status"] == "proved" and r["id"] not in PROOFS]
    problems += [f"{r['id']}: unknown unit {r['unit']}" for r in rows if r["unit"] not in UNITS]
    if problems:
        print("\n".join(problems))
        return 1

    chosen = [r for r in rows if r["status"] in ("enabled",) + SURVIVING_STATUS and (not args.ids or r["id"] in args.ids)]
    if args.ids and len(chosen) != len(args.ids):
        print("not every id given is an enabled row")
        return 1
    if not chosen:
        print("no enabled mutants")
        return 1

    # Every run works on one copy of the tree, taken now, so that edits made meanwhile cannot mix in
    os.makedirs(BUILD, exist_ok=True)
    copy_tree(ROOT, SNAPSHOT)

    results = run_all(chosen, jobs, args.timeout, args.keep, not args.no_baseline)
    for row in chosen:
        row["result"] = results[row["id"]][0]
    write_table(rows)

    # Survivors and rows that could not be judged
    failed = []
    for row in chosen:
        if row["result"] == "killed" and row["id"] in KNOWN_SURVIVORS:
            print(f"{row['id']}: killed, remove it from the known survivors")
            failed.append(row)
            continue
        if row["result"] == "killed" and row["status"] in SURVIVING_STATUS:
            print(f"{row['id']}: killed, but marked {row['status']} as equivalent")
            failed.append(row)
            continue
        if row["result"] == "killed" or (row["result"] == "survived" and row["status"] in SURVIVING_STATUS):
            continue
        if row["result"] == "survived" and row["id"] in KNOWN_SURVIVORS:
            print(f"KNOWN ISSUE {row['id']}: survived [{KNOWN_SURVIVORS[row['id']]}]")
            continue
        failed.append(row)
        hint = {
            "survived": "needs a new test or an equivalence proof",
            "not built": "does not build, remove the row and draw a replacement",
            "line gone": "its line is gone, remove the row and draw a replacement",
            "timed out": "hit the wall-clock limit, which is not a kill",
            "runaway": f"wrote more than {MAX_BYTES >> 30} GiB and was stopped, which is not a kill",
            "baseline fails": "cannot run, because its test fails without any mutant",
        }.get(row["result"], "")
        print(f"{row['id']}: {row['result']}, {hint}")
    killed = sum(r["result"] == "killed" for r in chosen)
    print(f"{killed} of {len(chosen)} mutants killed, {sum(r['status'] == 'proved' for r in chosen)} proved "
          f"equivalent, {sum(r['status'] == 'waived' for r in chosen)} waived, "
          f"{sum(r['status'] == 'waiting' for r in rows)} waiting for their unit's tests")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
