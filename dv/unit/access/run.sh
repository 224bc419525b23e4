#!/usr/bin/env bash
# Builds tb_access per build and per group of cases, and runs it from random initial state on fixed
# seeds.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out="${BUILD_DIR:-$root/build}/unit_access"
builds="${BUILDS:-0 1 4 6}"
seeds="${SEEDS:-$(seq -s " " 1 32)}"
# CASES picks the register cases, the network cases or both. Each group is a compile of its own
# (the network cases under AMB_ACCESS_NETWORK), and with JOBS at 2 or more the two groups of a
# build compile and run side by side, with one make job each.
cases="${CASES:-register network}"
jobs="${JOBS:-2}"
status=0

# One group of one build: the compile, then every seed
run_group() {
  local build=$1 group=$2
  local dir="$out/build$build/$group"
  local define=()
  case "$group" in
    register) ;;
    network) define=(+define+AMB_ACCESS_NETWORK) ;;
    *)
      echo "FAIL tb_access: CASES names '$group', not register or network"
      return 1
      ;;
  esac
  # At -O1 the C++ compile took most of the bench's time, so it is unoptimised.
  amb_unit_build "$dir" tb_access -O0 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -GBUILD="$build" "${define[@]}" +incdir+dv/model \
    rtl/pkg/amb_pkg.sv -F rtl/hub/access.f dv/unit/access/tb_access.sv \
    || {
      echo "FAIL tb_access build $build $group cases: $amb_unit_error"
      return 1
    }
  local rc=0
  for seed in $seeds; do
    local log="$dir/run_seed$seed.log"
    local sim_rc=0
    "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1 || sim_rc=$?
    if [ "$sim_rc" = 0 ] && grep -q "^PASS" "$log"; then
      echo "seed $seed: $(grep -m1 '^PASS' "$log")"
    else
      echo "seed $seed: FAIL tb_access build $build $group cases (exit $sim_rc), see $log"
      grep -m3 -E "^FAIL|ERROR|Assertion|%Error" "$log" || true
      rc=1
      [ -n "${FAIL_FAST:-}" ] && break
    fi
  done
  return $rc
}

for build in $builds; do
  if [ "$jobs" -ge 2 ]; then
    pids=()
    for group in $cases; do
      mkdir -p "$out/build$build"
      JOBS=1 run_group "$build" "$group" > "$out/build$build/$group.out" 2>&1 &
      pids+=($!)
    done
    for pid in "${pids[@]}"; do wait "$pid" || status=1; done
    for group in $cases; do cat "$out/build$build/$group.out"; done
  else
    for group in $cases; do
      run_group "$build" "$group" || status=1
      [ -n "${FAIL_FAST:-}" ] && [ $status != 0 ] && break
    done
  fi
  [ -n "${FAIL_FAST:-}" ] && [ $status != 0 ] && break
done
exit $status
