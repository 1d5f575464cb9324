#!/usr/bin/env python3
"""Build and run the counter testbench."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_bench  # noqa: E402

FILES = ["rtl/srdc_pkg.sv", "rtl/srdc_regs_pkg.sv", "rtl/srdc_fe_pkg.sv", "rtl/srdc_sector_counters.sv",
         "rtl/srdc_nco.sv", "dv/counters/srdc_counters_tb.sv"]
TESTS = ["counters"]

if __name__ == "__main__":
    sys.exit(unit_bench.main(__doc__, "counters", "srdc_counters_tb", FILES, TESTS, "counts held at their limits"))
