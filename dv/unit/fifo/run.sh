#!/usr/bin/env bash
# Builds and runs the failure FIFO unit testbench over collar counts and depths.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_fifo
status=0
# Each line: collars, depth, seed
for config in "16 64 1" "64 64 2" "1 64 3" "5 8 4"; do
  read -r collars depth seed <<<"$config"
  dir="$out/n${collars}_d${depth}"
  mkdir -p "$dir"
  # The testbench forces the overflow count, which Verilator reports as a second driver. Each
  # configuration runs in seconds, so its C++ compiles unoptimised.
  # From the tree root on relative paths, one compile per file, and stopped at the first error
  # (AMB_FAIL_FAST, which a passing run never reaches): make mutants then builds the same C++ in its
  # copy of the tree and takes what a mutant leaves unchanged from the compiler cache.
  if ! (cd "$root" && verilator --binary --timing --assert -Wno-MULTIDRIVEN --top-module tb_amb_fail_fifo \
    -GNUM_COLLARS="$collars" -GDEPTH="$depth" -GSEED="$seed" -F dv/unit/fifo/fifo.f \
    -MAKEFLAGS OPT_FAST=-O0 --output-groups 0 +define+AMB_FAIL_FAST \
    --build-jobs 2 -Mdir "$dir/obj" -o tb) >"$dir/build.log" 2>&1; then
    echo "FAIL fifo unit $collars collars depth $depth: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
    continue
  fi
  sim_rc=0
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS fifo unit $collars collars depth $depth"
  else
    echo "FAIL fifo unit $collars collars depth $depth (exit $sim_rc): $(grep -m1 -E '^TEST FAILED|ERROR|%Error' "$dir/run.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
  fi
done
exit $status
