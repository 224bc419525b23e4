#!/usr/bin/env bash
# Builds and runs the failure FIFO unit testbench over collar counts and depths.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out=${BUILD_DIR:-$root/build}/unit_fifo
status=0
# Each line: collars, depth, seed
for config in "16 64 1" "64 64 2" "1 64 3" "5 8 4"; do
  read -r collars depth seed <<<"$config"
  dir="$out/n${collars}_d${depth}"
  # The testbench forces the overflow count, which Verilator reports as a second driver. Each
  # configuration runs in seconds, so its C++ compiles unoptimised.
  if ! amb_unit_build "$dir" tb_amb_fail_fifo -O0 -Wno-MULTIDRIVEN \
    -GNUM_COLLARS="$collars" -GDEPTH="$depth" -GSEED="$seed" -F dv/unit/fifo/fifo.f; then
    echo "FAIL fifo unit $collars collars depth $depth: $amb_unit_error"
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
