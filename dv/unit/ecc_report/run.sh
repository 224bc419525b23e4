#!/usr/bin/env bash
# Builds and runs the ECC record unit testbench on shapes with one 64-bit, six 16-bit and one 128-bit lanes.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_ecc_report
jobs=${JOBS:-2}
status=0
# Each line: shape, seed
for config in "0 1" "1 2" "2 3"; do
  read -r shape seed <<<"$config"
  dir="$out/s${shape}"
  mkdir -p "$dir"
  # The testbench is not held to the RTL lint rules, so its warnings stay in the build log. The
  # bench runs in seconds, so its C++ compiles unoptimised.
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --top-module tb_amb_ecc_report \
    -GSHAPE_SEL="$shape" -GSEED="$seed" -F "$rtl/pkg/pkg.f" "$rtl/collar/amb_ecc_report.sv" \
    "$here/tb_amb_ecc_report.sv" -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
    --build-jobs "$jobs" -Mdir "$dir/obj" -o tb >"$dir/build.log" 2>&1; then
    echo "FAIL ecc_report unit shape $shape: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
    continue
  fi
  sim_rc=0
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS ecc_report unit shape $shape: $(grep -m1 '^TEST PASSED' "$dir/run.log")"
  else
    echo "FAIL ecc_report unit shape $shape (exit $sim_rc): $(grep -m1 -E '^TEST FAILED|ERROR|%Error' "$dir/run.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
  fi
done
exit $status
