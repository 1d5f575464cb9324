#!/bin/sh
# Build the equalizer testbench and run every case against the reference model
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
# COVERAGE=1 adds line and cover-point coverage, one data file per case
coverage=""
default=$root/build/eq
if [ -n "${COVERAGE:-}" ]; then
  coverage="--coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O0"
  default=$root/build/coverage/eq
fi
build=${BUILD_DIR:-$default}
mkdir -p "$build"

files=""
for f in $(cat "$root/rtl/srdc_eq2d.f"); do files="$files $root/$f"; done

verilator --binary --timing --assert $coverage -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
  --x-assign unique --x-initial unique \
  -I"$root/rtl" --top-module tb_eq -Mdir "$build/obj" -o tb_eq \
  $files "$root/dv/eq/tb_eq.sv" >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

cases=${*:-$(python3 "$root/dv/eq/eq_cases.py" list)}
status=0
for c in $cases; do
  python3 "$root/dv/eq/eq_cases.py" gen "$c" "$build/$c.stim"
  args=$(python3 "$root/dv/eq/eq_cases.py" args "$c")
  data=""
  [ -z "$coverage" ] || data="+verilator+coverage+file+$build/$c.dat"
  if ! "$build/obj/tb_eq" +stim="$build/$c.stim" +out="$build/$c.out" +verilator+rand+reset+2 \
      +verilator+seed+7 $args $data >"$build/$c.log" 2>&1; then
    echo "$c: simulation failed"
    tail -5 "$build/$c.log"
    status=1
    continue
  fi
  python3 "$root/dv/eq/eq_cases.py" check "$c" "$build/$c.out" || status=1
done
exit $status
