#!/usr/bin/env bash
# Builds and runs the scheduler unit testbench on its own configurations and on the default build.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_sched
status=0
for build in 99 98 0; do
  dir="$out/b$build"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal --top-module tb_amb_scheduler \
    -GBUILD="$build" -F "$here/sched.f" -CFLAGS -O2 --build-jobs 2 -Mdir "$dir/obj" -o tb \
    >"$dir/build.log" 2>&1; then
    echo "FAIL build $build: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
    status=1
    continue
  fi
  "$dir/obj/tb" >"$dir/run.log" 2>&1
  if grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS sched unit build $build"
  else
    echo "FAIL sched unit build $build: $(grep -m1 -E '^TEST FAILED|ERROR|%Error' "$dir/run.log")"
    status=1
  fi
done
exit $status
