#!/usr/bin/env python3
"""Build and run the ingress testbench."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_bench  # noqa: E402

FILES = ["rtl/srdc_pkg.sv", "rtl/srdc_fe_pkg.sv", "rtl/srdc_ingress.sv", "dv/ingress/srdc_ingress_tb.sv"]
TESTS = ["base_high", "base_low", "gain_high", "gain_low", "freeze"]

if __name__ == "__main__":
    sys.exit(unit_bench.main(__doc__, "ingress", "srdc_ingress_tb", FILES, TESTS, "limits reached"))
