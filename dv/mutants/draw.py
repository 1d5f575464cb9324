#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
BANNER = ("# Deliberate test bugs. Each row is a one-line fault that run.py applies only to a copy "
          "of the tree under build/mutants/<id>/, never to the RTL itself.")
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "result", "reason"]

# Unit files, the test that owns them and the file list used to check that a mutant builds
SEQREGS_FILES = ["rtl/srdc_pkg.sv", "rtl/srdc_regs_pkg.sv", "rtl/srdc_fifo.sv", "rtl/srdc_ram_1p.sv",
                 "rtl/srdc_ram_1r1w.sv", "rtl/srdc_sector_counters.sv", "rtl/srdc_sequencer.sv",
                 "rtl/srdc_regs.sv"]
# The reassembly and output FIFO bench of dv/detector/run.py, without the engines
OUTPATH_TESTS = ["steady", "short", "edges", "fast_engines", "stalls", "stall_short", "reserve", "flush_idle",
                 "flush_busy", "flush_stalled", "flush_first_beat", "flush_mid_packet", "flush_mid_stall",
                 "flush_overflowed", "reset_busy", "reset_stalled"]
UNITS = {
    "sova": {
        "files": ["srdc_sova.sv", "srdc_traceback.sv", "srdc_sova_rel.sv", "srdc_sova_obuf.sv"],
        "test": "python3 dv/sova/run_sova.py",
        "filelist": "rtl/srdc_sova.f",
    },
    "detector": {
        "files": ["srdc_detector.sv", "srdc_dispatch.sv", "srdc_engine_inbuf.sv", "srdc_reassembly.sv",
                  "srdc_out_fifo.sv"],
        "test": "python3 dv/detector/run.py",
        "filelist": "rtl/srdc_detector.f",
    },
    "engine": {
        "files": ["srdc_engine.sv", "srdc_engine_ctl.sv", "srdc_engine_bm.sv", "srdc_engine_cand.sv",
                  "srdc_engine_acs.sv", "srdc_engine_runner.sv", "srdc_engine_l2.sv", "srdc_engine_best.sv"],
        "test": "python3 dv/engine/run_engine.py",
        "filelist": "rtl/srdc_engine.f",
    },
    "eq2d": {
        "files": ["srdc_eq2d.sv", "srdc_eq_bank.sv", "srdc_eq_ctrl.sv", "srdc_eq_fir.sv", "srdc_eq_fir_col.sv",
                  "srdc_eq_fir_window.sv", "srdc_eq_fir_out.sv", "srdc_elastic_buf.sv"],
        "test": "sh dv/eq/run.sh",
        "filelist": "rtl/srdc_eq2d.f",
    },
    "lms": {
        "files": ["srdc_eq_lms.sv"],
        "test": "sh dv/eq/run.sh",
        "filelist": "rtl/srdc_eq2d.f",
    },
    "seqregs": {
        "files": ["srdc_sequencer.sv", "srdc_regs.sv", "srdc_sector_counters.sv"],
        "test": "sh dv/seqregs/run.sh",
        "filelist": SEQREGS_FILES,
    },
    "frontend": {
        "files": ["srdc_ingress.sv", "srdc_timing.sv", "srdc_timing_ctrl.sv", "srdc_timing_loop.sv", "srdc_nco.sv",
                  "srdc_interp.sv", "srdc_sync_search.sv", "srdc_col_assembly.sv", "srdc_frontend.sv"],
        "test": "python3 dv/timing/run_timing.py",
        "filelist": "rtl/srdc_frontend.f",
    },
    # Narrower units over files of the units above, for draws that target their features
    "sequencer": {
        "files": ["srdc_sequencer.sv"],
        "test": "sh dv/seqregs/run.sh",
        "filelist": SEQREGS_FILES,
    },
    "outpath": {
        "files": ["srdc_reassembly.sv", "srdc_out_fifo.sv"],
        "test": "python3 dv/detector/run.py " + " ".join(OUTPATH_TESTS),
        "filelist": "rtl/srdc_detector.f",
    },
    "eqctrl": {
        "files": ["srdc_elastic_buf.sv", "srdc_eq_ctrl.sv"],
        "test": "sh dv/eq/run.sh",
        "filelist": "rtl/srdc_eq2d.f",
    },
    "timing": {
        "files": ["srdc_timing_ctrl.sv"],
        "test": "python3 dv/timing/run_timing.py",
        "filelist": "rtl/srdc_frontend.f",
    },
    "loop": {
        "files": ["srdc_timing_loop.sv"],
        "test": "python3 dv/timing/run_timing.py",
        "filelist": "rtl/srdc_frontend.f",
    },
    "offset": {
        "files": ["srdc_offset_est.sv", "srdc_offset_products.sv", "srdc_offset_windows.sv", "srdc_offset_dec.sv"],
        "test": "python3 dv/offset/run_offset.py",
        "filelist": "rtl/srdc_offset_est.f",
    },
}
OPERATORS = ["invert_condition", "swap_logic", "swap_add_sub", "swap_relation", "constant_by_one", "drop_term",
             "stuck_enable"]

CONTROL_NAME = re.compile(r"valid|ready|enable|_en\b|state|push|pop|_we\b|_re\b|\bgo_|fire|busy|done|start|stall|"
                          r"flush|req|ack|pending|full|empty|active|wait|abort|hold|freeze|lock|last|count|clear|"
                          r"load|take|kill|retire|idle")
ENABLES = {"valid", "ready", "en", "enable", "push", "pop", "we", "re", "fire", "start", "load", "clear", "flush",
           "req", "ack", "take", "kill", "retire", "hold", "freeze", "inc", "shift", "update", "step", "strobe"}
ASSIGN = re.compile(r"^(\s*)(assign\s+)?([A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.\w+)*)\s*(<=|=|\|=|&=|\+=|-=)\s*(.*);\s*$")
IF_LINE = re.compile(r"^(\s*)((?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin\s*)$")
TOKEN = re.compile(r"\s+|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d+(?=')|\d+|[A-Za-z_$][\w$]*|"
                   r"===|!==|<<<|>>>|&&|\|\||==|!=|<=|>=|<<|>>|\+:|-:|.")


def line_kind(lines):
    """Per line, None inside checks, else whether it sits in a reset flop block or an FSM."""
    marks = []
    in_reset_ff = False
    ff_indent = None
    in_fsm = False
    fsm_indent = None
    in_assert = 0
    checks_only = False
    for text in lines:
        stripped = text.strip()
        indent = len(text) - len(text.lstrip())
        if stripped.startswith("`ifndef SYNTHESIS"):
            checks_only = True
        elif stripped.startswith("`endif"):
            checks_only = False
        if checks_only or in_assert or "`SRDC_" in stripped:
            in_assert += stripped.count("(") - stripped.count(")")
            in_assert = max(in_assert, 0)
            marks.append(None)
            continue
        if stripped.startswith("always"):
            in_reset_ff = stripped.startswith("always_ff") and "negedge rst_ni" in stripped
            ff_indent = indent
            in_fsm = False
            fsm_indent = indent
        elif ff_indent is not None and indent == ff_indent and stripped.startswith("end"):
            in_reset_ff = False
            ff_indent = None
        if re.match(r"(unique\s+)?case\s*\(\s*\w*state", stripped):
            in_fsm = True
        if fsm_indent is not None and indent == fsm_indent and stripped.startswith("end"):
            in_fsm = False
        marks.append(in_reset_ff or in_fsm)
    return marks


def tokens(expr):
    """Split an expression into tokens, with the bracket depth of each."""
    out = []
    depth = 0
    for match in TOKEN.finditer(expr):
        tok = match.group(0)
        if tok == "]":
            depth -= 1
        out.append([tok, depth])
        if tok == "[":
            depth += 1
    return out


def join(toks):
    return "".join(t[0] for t in toks)


def is_operand_end(tok):
    return bool(re.match(r"[\w$)\]']", tok[-1:])) if tok.strip() else False


def previous(toks, i):
    j = i - 1
    while j >= 0 and not toks[j][0].strip():
        j -= 1
    return toks[j][0] if j >= 0 else ""


def following(toks, i):
    j = i + 1
    while j < len(toks) and not toks[j][0].strip():
        j += 1
    return toks[j][0] if j < len(toks) else ""


def bump_constant(tok):
    """Change a literal by one, or return None where it is not a value."""
    if tok in ("'0", "'1"):
        return "'1" if tok == "'0" else "'0"
    m = re.fullmatch(r"(\d*)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", tok)
    if m:
        width, signed, base, digits = m.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = (1 << int(width)) - 1 if width else None
        value = value - 1 if limit is not None and value == limit else value + 1
        text = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
        return f"{width}'{signed}{base}{text}"
    if re.fullmatch(r"\d+", tok):
        return str(int(tok) + 1)
    return None


def drop_last_term(toks):
    """Remove the last operand of the loosest operator at the top of the expression."""
    level = 0
    found = {}
    for i, (tok, depth) in enumerate(toks):
        if tok in "({":
            level += 1
        elif tok in ")}":
            level -= 1
        elif level == 0 and depth == 0:
            if tok in ("?", ":"):
                return None
            if tok in ("&&", "||", "|", "^", "&", "+", "-") and is_operand_end(previous(toks, i)):
                found.setdefault(tok, []).append(i)
    for group in (("||",), ("&&",), ("|",), ("^",), ("&",), ("+", "-")):
        hits = sorted(i for op in group for i in found.get(op, []))
        if hits:
            cut = hits[-1]
            return join(toks[:cut]).rstrip()
    return None


def mutate(op, expr, lhs, is_if):
    """Apply one operator to an expression; None where it does not apply."""
    toks = tokens(expr)
    if op == "invert_condition":
        return f"!({expr})" if is_if else None
    if op == "stuck_enable":
        words = re.sub(r"(_[iodqn])+$", "", lhs.split("[")[0].split(".")[-1]).split("_")
        if is_if or not (words[-1] in ENABLES or words[0] == "go"):
            return None
        if re.fullmatch(r"'[01]|\d*'[bB][01]+|\d+", expr.strip()):
            return None
        return "'0"
    if op == "drop_term":
        return drop_last_term(toks)
    swaps = {
        "swap_logic": {"&&": "||", "||": "&&"},
        "swap_add_sub": {"+": "-", "-": "+"},
        "swap_relation": {"<": "<=", "<=": "<", ">": ">=", ">=": ">", "==": "!=", "!=": "=="},
    }
    for i, (tok, depth) in enumerate(toks):
        if depth:
            continue
        if op in swaps and tok in swaps[op]:
            if op == "swap_add_sub" and not is_operand_end(previous(toks, i)):
                continue
            if op == "swap_relation" and tok in ("<", ">") and following(toks, i) in ("<", ">"):
                continue
            toks[i][0] = swaps[op][tok]
            return join(toks)
        if op == "constant_by_one" and following(toks, i) not in ("'", "{", "("):
            new = bump_constant(tok)
            if new is not None and previous(toks, i) != "'":
                toks[i][0] = new
                return join(toks)
    return None


def candidates(path):
    """Yield (line number, kind, {operator: new line}) for each mutable statement."""
    with open(os.path.join(ROOT, path)) as f:
        lines = f.read().split("\n")
    marks = line_kind(lines)
    for number, (text, mark) in enumerate(zip(lines, marks), start=1):
        if mark is None or "\t" in text or "//" in text or "automatic" in text:
            continue
        m_if = IF_LINE.match(text)
        m_as = ASSIGN.match(text)
        if m_if:
            indent, head, expr, tail = m_if.groups()
            if expr.count("(") != expr.count(")") or "rst_n" in expr:
                continue
            lhs = ""
            control = mark or bool(CONTROL_NAME.search(expr))
            build = lambda new, h=head, i=indent, t=tail: f"{i}{h}({new}){t}"
        elif m_as:
            indent, keyword, lhs, assign_op, expr = m_as.groups()
            if re.match(r"(for|if|return|logic|localparam|parameter)\b", lhs) or expr.count("(") != expr.count(")"):
                continue
            control = mark or bool(CONTROL_NAME.search(lhs))
            build = lambda new, i=indent, k=keyword or "", left=lhs, a=assign_op: f"{i}{k}{left} {a} {new};"
        else:
            continue
        options = {}
        for op in OPERATORS:
            new = mutate(op, expr, lhs, bool(m_if))
            if new is not None and new.strip() != expr.strip():
                options[op] = build(new)
        if options:
            yield number, "control" if control else "data", options


FRAGMENT = re.compile(r"^(\s*)((?:&&|\|\||[A-Za-z_]\w*\s*:)\s*)?(.*?)\s*(;|,)?\s*$")


def line_options(path, number):
    """Operators that apply to one named line, a statement or one line of a longer statement."""
    for found, kind, options in candidates(path):
        if found == number:
            return kind, options
    with open(os.path.join(ROOT, path)) as f:
        text = f.read().split("\n")[number - 1]
    # One line of a statement that goes on over several lines
    indent, head, expr, tail = FRAGMENT.match(text).groups()
    if not expr or "//" in text or expr.count("(") != expr.count(")"):
        return None, {}
    options = {}
    for op in OPERATORS:
        new = mutate(op, expr, "", False)
        if new is not None and new.strip() != expr.strip():
            options[op] = f"{indent}{head or ''}{new}{tail or ''}"
    return "control" if CONTROL_NAME.search(text) else "data", options


def named_rows(places, enabled, directory):
    """Rows on the lines that implement a feature, each given as unit:file:line:operator."""
    rows = []
    for place in places:
        unit, path, number, op = place.split(":")
        if unit not in UNITS or os.path.basename(path) not in UNITS[unit]["files"]:
            raise SystemExit(f"{place}: the file is not one of unit {unit}")
        kind, options = line_options(path, int(number))
        if op not in options:
            raise SystemExit(f"{place}: {op} does not apply, only {', '.join(options) or 'nothing'}")
        if not builds(unit, path, int(number), options[op], directory):
            raise SystemExit(f"{place}: {op} does not build")
        with open(os.path.join(ROOT, path)) as f:
            old = f.read().split("\n")[int(number) - 1]
        rows.append({
            "unit": unit, "file": path, "line": number, "kind": kind, "operator": op,
            "old": old.strip(), "new": options[op].strip(), "test": UNITS[unit]["test"],
            "status": "enabled" if unit in enabled else "waiting", "result": "-", "reason": "-",
        })
    return rows


def random_source(seed, directory):
    """A fixed byte stream for shuf, so that every draw with the same seed is the same draw."""
    path = os.path.join(directory, "random")
    with open(path, "wb") as f:
        for counter in range(1 << 14):
            f.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuffled(items, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def filelist(root, unit):
    files = UNITS[unit]["filelist"]
    if isinstance(files, list):
        return files
    with open(os.path.join(root, files)) as f:
        return [line.strip() for line in f if line.strip()]


def lint(root, unit):
    """True when the unit's files still elaborate in Verilator."""
    cmd = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-I" + os.path.join(root, "rtl"),
           *[os.path.join(root, f) for f in filelist(root, unit)]]
    return subprocess.run(cmd, capture_output=True).returncode == 0


def builds(unit, path, number, new_line, directory):
    """Lint the unit with one line replaced, in a scratch copy of rtl/."""
    scratch = os.path.join(directory, "lint")
    shutil.rmtree(scratch, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(scratch, "rtl"))
    target = os.path.join(scratch, path)
    with open(target) as f:
        lines = f.read().split("\n")
    lines[number - 1] = new_line
    with open(target, "w") as f:
        f.write("\n".join(lines))
    return lint(scratch, unit)


def read_table():
    with open(TABLE) as f:
        rows = [line for line in f if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    # make formal reads the table while make mutants may write it, so swap it in whole
    temporary = f"{TABLE}.{os.getpid()}"
    with open(temporary, "w") as f:
        f.write(BANNER + "\n")
        writer = csv.DictWriter(f, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    os.replace(temporary, TABLE)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows to draw, half of them control logic")
    parser.add_argument("--seed", default="srdc-mutants-1", help="seed of the shuf random source")
    parser.add_argument("--add", action="store_true", help="add rows to the existing table")
    parser.add_argument("--enabled", default="", help="comma-separated units whose own tests pass")
    parser.add_argument("--units", default="", help="comma-separated units to draw from (default: all)")
    parser.add_argument("--at", nargs="*", default=[], metavar="UNIT:FILE:LINE:OPERATOR",
                        help="add rows on these lines instead of drawing, for lines that carry one feature")
    args = parser.parse_args()

    rows = []
    if os.path.exists(TABLE):
        if not args.add:
            print("the table exists already, and later draws only add rows (use --add with a new seed)")
            return 1
        rows = read_table()
    taken = {(r["file"], r["old"].strip()) for r in rows}
    enabled = set(filter(None, args.enabled.split(",")))
    units = set(filter(None, args.units.split(","))) or set(UNITS)
    unknown = (enabled | units) - set(UNITS)
    if unknown:
        print("unknown units: " + " ".join(sorted(unknown)))
        return 1

    # Candidate lines by kind
    pool = {"control": [], "data": []}
    found = {}
    for unit, info in UNITS.items():
        if unit not in units:
            continue
        for name in info["files"]:
            path = "rtl/" + name
            with open(os.path.join(ROOT, path)) as f:
                text = f.read().split("\n")
            for number, kind, options in candidates(path):
                if (path, text[number - 1].strip()) in taken:
                    continue
                key = f"{path}:{number}"
                pool[kind].append(key)
                found[key] = (unit, kind, options, text[number - 1])

    new_rows = []
    with tempfile.TemporaryDirectory() as directory:
        if args.at:
            if not args.add:
                print("rows on named lines go into the existing table (use --add)")
                return 1
            new_rows = named_rows(args.at, enabled, directory)
            if any((r["file"], r["old"]) in taken for r in new_rows):
                print("a named line already has a row")
                return 1
            args.count = 0
        source = random_source(args.seed, directory)
        for kind, want in (("control", args.count // 2), ("data", args.count - args.count // 2)):
            picked = 0
            for key in shuffled(sorted(pool[kind]), source):
                if picked == want:
                    break
                unit, _, options, old = found[key]
                path, number = key.rsplit(":", 1)
                names = sorted(options, key=OPERATORS.index)
                digest = hashlib.sha256(f"{args.seed}:{key}".encode()).digest()
                op = names[int.from_bytes(digest[:4], "big") % len(names)]
                if not builds(unit, path, int(number), options[op], directory):
                    print(f"{key}: {op} does not build, skipped")
                    continue
                picked += 1
                new_rows.append({
                    "unit": unit, "file": path, "line": number, "kind": kind, "operator": op,
                    "old": old.strip(), "new": options[op].strip(), "test": UNITS[unit]["test"],
                    "status": "enabled" if unit in enabled else "waiting", "result": "-", "reason": "-",
                })
            if picked < want:
                print(f"only {picked} {kind} lines could be drawn")
                return 1

    # Ids continue after the existing rows
    order = list(UNITS)
    new_rows.sort(key=lambda r: (order.index(r["unit"]), r["file"], int(r["line"])))
    start = max((int(r["id"][1:]) for r in rows), default=0)
    for index, row in enumerate(new_rows, start=start + 1):
        row["id"] = f"M{index:02d}"
    write_table(rows + new_rows)
    print(f"{len(new_rows)} rows drawn into {os.path.relpath(TABLE, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
