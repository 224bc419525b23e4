#!/usr/bin/env bash
# Builds and runs the scheduler unit testbench on its own configurations and on the default build.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_sched
status=0
# The default build compiles fastest, so it goes first; FAIL_FAST stops at the first failure.
# SCHED_BUILDS picks some of them.
for build in ${SCHED_BUILDS:-0 99 98}; do
  dir="$out/b$build"
  mkdir -p "$dir"
  # The bench runs in seconds, so its C++ compiles unoptimised: that takes a quarter of the -O2 time.
  # From the tree root on relative paths, one compile per file, and stopped at the first error
  # (AMB_FAIL_FAST, which a passing run never reaches): make mutants then builds the same C++ in its
  # copy of the tree and takes what a mutant leaves unchanged from the compiler cache.
  if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal --top-module tb_amb_scheduler \
    -GBUILD="$build" -F dv/unit/sched/sched.f -MAKEFLAGS OPT_FAST=-O0 --output-groups 0 +define+AMB_FAIL_FAST \
    --build-jobs 2 -Mdir "$dir/obj" -o tb) \
    >"$dir/build.log" 2>&1; then
    echo "FAIL build $build: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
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
