#!/usr/bin/env bash
# Builds and runs the scheduler unit testbench on its own configurations and on the default build.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out=${BUILD_DIR:-$root/build}/unit_sched
status=0
# The default build compiles fastest, so it goes first; FAIL_FAST stops at the first failure.
# SCHED_BUILDS picks some of them.
for build in ${SCHED_BUILDS:-0 99 98}; do
  dir="$out/b$build"
  # The bench runs in seconds, so its C++ compiles unoptimised: that takes a quarter of the -O2 time.
  if ! amb_unit_build "$dir" tb_amb_scheduler -O0 -Wno-fatal \
    -GBUILD="$build" -F dv/unit/sched/sched.f; then
    echo "FAIL build $build: $amb_unit_error"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
    continue
  fi
  sim_rc=0
  "$dir/obj/tb" >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS sched unit build $build"
  else
    echo "FAIL sched unit build $build (exit $sim_rc): $(grep -m1 -E '^TEST FAILED|ERROR|%Error' "$dir/run.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
  fi
done
exit $status
