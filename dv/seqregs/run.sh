#!/bin/sh
# Build and run the sequencer and register testbench; exit status is non-zero on any failure
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
# COVERAGE=1 adds line and cover-point coverage
coverage=""
build="$root/build/seqregs"
if [ -n "${COVERAGE:-}" ]; then
  coverage="--coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O0"
  build="$root/build/coverage/seqregs"
fi
mkdir -p "$build"
verilator --binary --timing --assert $coverage -j 2 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -I"$root/rtl" -I"$root/dv/seqregs" --Mdir "$build/obj" --top-module srdc_seqregs_tb \
  -o srdc_seqregs_tb \
  "$root/rtl/srdc_pkg.sv" "$root/rtl/srdc_regs_pkg.sv" "$root/rtl/srdc_fifo.sv" \
  "$root/rtl/srdc_ram_1p.sv" "$root/rtl/srdc_ram_1r1w.sv" "$root/rtl/srdc_sector_counters.sv" \
  "$root/rtl/srdc_sequencer.sv" "$root/rtl/srdc_regs.sv" \
  "$root/dv/seqregs/srdc_seqregs_tb.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
data=""
[ -z "$coverage" ] || data="+verilator+coverage+file+$build/coverage.dat"
"$build/obj/srdc_seqregs_tb" +verilator+rand+reset+2 +verilator+seed+7 $data "$@"
