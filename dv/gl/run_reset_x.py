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
SIM_TIMEOUT = 1800

# Control outputs of each block, and data outputs that must be known while a
# control output is high. A block whose ports carry no control signal names
# its valid registers instead, and the check reads their flops' outputs.
BLOCKS = {
    "srdc_regs": {
        "control": ["pready_o", "pslverr_o", "irq_o", "cfg_fe_o", "cfg_det_o", "bank_active_o", "swap_req_o",
                    "dp_reset_o", "bank_gnt_o", "thr_gnt_o"],
        "qualified": {},
    },
    "srdc_sequencer": {
        "control": ["desc_ready_o", "swap_take_o", "copy_busy_o", "flush_busy_o", "flush_done_o", "pair_lost_o",
                    "flush_o", "flush_req_o", "sec_start_o", "sec_ctx_valid_o", "sec_abort_o", "retire_valid_o",
                    "stat_push_o"],
        "qualified": {"sec_start_o": ["sec_first_o", "sec_has_slot_o", "sec_slot_o", "sec_tag_o", "sec_status_o"],
                      "sec_ctx_valid_o": ["sec_ctx_o"],
                      "retire_valid_o": ["retire_tag_o", "retire_status_o"],
                      "stat_push_o": ["stat_rec_o"]},
    },
    "srdc_sector_counters": {
        "control": ["cnt_o"],
        "qualified": {},
    },
    "srdc_ingress": {
        "control": ["mark_o"],
        "qualified": {},
    },
    "srdc_timing": {
        "control": ["sec_end_o", "retire_ready_o", "ing_start_o", "ing_run_o", "ing_freeze_o", "fe_valid_o",
                    "erase_inc_o", "slip_o", "sync_o"],
        "qualified": {"erase_inc_o": ["erase_slot_o", "erase_cols_o"],
                      "slip_o": ["slip_slot_o"],
                      "sync_o": ["sync_found_o", "sync_slot_o"]},
    },
    "srdc_elastic_buf": {
        "control": ["sec_valid_o", "end_valid_o", "wr_count_o", "lost_o", "drop_o"],
        "qualified": {"sec_valid_o": ["sec_o"], "end_valid_o": ["end_o"]},
    },
    "srdc_eq_ctrl": {
        "control": ["sec_pop_o", "end_pop_o", "rd_en_o", "keep_valid_o", "load_start_o", "streaming_o",
                    "tok_valid_o", "seg_bank_pop_o"],
        "qualified": {"rd_en_o": ["rd_addr_o"],
                      "keep_valid_o": ["keep_ptr_o"],
                      "load_start_o": ["load_set_o", "load_copy_o", "load_bank_o"],
                      "tok_valid_o": ["tok_o"]},
    },
    "srdc_eq_bank": {
        "control": ["load_busy_o", "load_done_o", "load_write_o", "bank_req_o"],
        "qualified": {"load_write_o": ["load_write_set_o"], "bank_req_o": ["bank_copy_o", "bank_addr_o"]},
    },
    "srdc_eq_fir": {
        "control": ["set_busy_o", "shift_valid_o", "win_valid_o", "eq_valid_o"],
        "qualified": {"shift_valid_o": ["shift_meta_o", "shift_set_o"], "eq_valid_o": ["eq_hdr_o"]},
    },
    "srdc_eq_lms": {
        "control": [],
        "internal": ["stream_beat_q", "window_valid_q", "side_valid_q", "l1_valid_q", "l2_valid_q", "l3_valid_q",
                     "l4_valid_q", "slot_valid_q"],
        "qualified": {},
    },
    "srdc_offset_est": {
        "control": ["thr_req_o", "bin_o", "bank_valid_o"],
        "qualified": {"thr_req_o": ["thr_copy_o", "thr_addr_o"],
                      "bin_o": ["bin_slot_o", "bin_value_o"],
                      "bank_valid_o": ["bank_o"]},
    },
    "srdc_engine_inbuf": {
        "control": ["wr_overrun_o", "hdr_full_o", "load_o", "col_valid_o"],
        "qualified": {"col_valid_o": ["col_sos_o", "col_eos_o", "hdr_o"]},
    },
    # An idle engine sends a pad step on every clock, and the header it holds is loaded by the
    # first step of a segment, so only a first step qualifies the header
    "srdc_engine": {
        "control": ["col_ready_o", "stp_valid_o"],
        "qualified": {"stp_valid_o": ["stp_pad_o", "stp_erase_o", "stp_first_o", "stp_last_o"],
                      "stp_first_o": ["stp_hdr_o"]},
    },
    "srdc_sova": {
        "control": ["ob_blk_done_o", "overrun_o"],
        "qualified": {"ob_blk_done_o": ["ob_blk_ncol_o", "ob_blk_seg_last_o"]},
    },
    "srdc_reassembly": {
        "control": ["rec_pop_o", "ob_re_o", "ob_blk_read_o", "push_o"],
        "qualified": {"ob_re_o": ["ob_raddr_o"],
                      "push_o": ["push_keep_o", "push_last_o", "push_tag_o", "push_status_o", "push_has_slot_o",
                                 "push_slot_o"]},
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


def register_pins(netlist, top, names):
    """Output pin of every flop of the named registers in the top module, as a hierarchical name."""
    text = open(netlist).read()
    start = re.search(rf"^module {re.escape(top)}\s*\(", text, re.MULTILINE)
    body = text[start.end():text.index("endmodule", start.end())]
    pins = []
    for name in names:
        found = re.findall(rf"^\s*(\w+)\s+(\\{re.escape(name)}(?:\[\d+\])?\$\S*)\s+\(", body, re.MULTILINE)
        if not found:
            raise ValueError(f"{top} has no flop of {name}")
        for cell, instance in found:
            pin = "QN" if "HQN" in cell else "Q"
            pins.append((name, f"u_dut.{instance} .{pin}"))
    return pins


def testbench(top, port_list, block, internal=()):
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
    watched = [(name, name) for name in block["control"]] + list(internal)
    if not watched:
        raise ValueError(f"{top} lists no control output")
    checks = [f"(^{{{', '.join(signal for _, signal in watched)}}}) === 1'bx"]
    for valid, data in block["qualified"].items():
        checks.append(f"({valid} !== '0 && (^{{{', '.join(data)}}}) === 1'bx)")
    shown = " ".join(f"{name}=%b" for name, _ in watched)
    lines += [
        "  task automatic check(input string phase);",
        f"    if ({' || '.join(checks)}) begin",
        "      errors++;",
        "      if (errors <= 5) begin",
        f"        $display(\"%s: unknown control output {shown}\", phase, {', '.join(signal for _, signal in watched)});",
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


def check(top, netlist, build):
    """Build and run the reset check of one block netlist. Returns the pass flag and what it printed."""
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return False, "FLOW_HOME is not set"
    cells = os.path.join(flow, "platforms", "asap7", "verilog", "stdcell")
    models = sorted(glob.glob(os.path.join(cells, "*RVT*.v"))) + [os.path.join(cells, "empty.v")]
    macros = sorted(glob.glob(os.path.join(ROOT, "syn", "fake*.sv")))
    for path in [netlist, *models]:
        if not os.path.isfile(path):
            return False, f"{path} is missing"

    os.makedirs(build, exist_ok=True)
    bench = os.path.join(build, f"tb_{top}_reset.sv")
    try:
        block = BLOCKS[top]
        internal = register_pins(netlist, top, block.get("internal", []))
        text = testbench(top, ports(netlist, top), block, internal)
    except ValueError as error:
        return False, str(error)
    with open(bench, "w") as f:
        f.write(text)

    image = os.path.join(build, "tb.vvp")
    result = subprocess.run(["iverilog", "-g2012", "-o", image, bench, netlist, *macros, *models],
                            capture_output=True, text=True)
    if result.returncode != 0:
        return False, result.stdout + result.stderr + "Icarus build failed"
    try:
        result = subprocess.run(["vvp", "-n", image], capture_output=True, text=True, timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, f"Icarus run timed out after {SIM_TIMEOUT} s"
    passed = result.returncode == 0 and "PASS:" in result.stdout and "FAIL" not in result.stdout
    return passed, result.stdout.strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top", choices=sorted(BLOCKS))
    parser.add_argument("netlist", help="the flow's 1_2_yosys.v or 6_final.v of the block")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "gl"))
    args = parser.parse_args()
    passed, text = check(args.top, args.netlist, os.path.join(args.build, args.top))
    print(text)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
