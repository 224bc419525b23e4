#!/usr/bin/env bash
# Builds tb_access per build and runs it from random initial state on fixed seeds.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out="${BUILD_DIR:-$root/build}/unit_access"
builds="${BUILDS:-0 1 4 6}"
seeds="${SEEDS:-$(seq -s " " 1 32)}"
status=0
# At -O1 the C++ compile took most of the bench's time, so it is unoptimised.
for build in $builds; do
  dir="$out/build$build"
  amb_unit_build "$dir" tb_access -O0 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -GBUILD="$build" \
    rtl/pkg/amb_pkg.sv -F rtl/hub/access.f dv/unit/access/tb_access.sv \
    || {
      echo "FAIL tb_access build $build: $amb_unit_error"
      status=1
      [ -n "${FAIL_FAST:-}" ] && break
      continue
    }
  for seed in $seeds; do
    log="$dir/run_seed$seed.log"
    sim_rc=0
    "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1 || sim_rc=$?
    if [ "$sim_rc" = 0 ] && grep -q "^PASS" "$log"; then
      echo "seed $seed: $(grep -m1 '^PASS' "$log")"
    else
      echo "seed $seed: FAIL tb_access build $build (exit $sim_rc), see $log"
      grep -m3 -E "^FAIL|ERROR|Assertion|%Error" "$log" || true
      status=1
      [ -n "${FAIL_FAST:-}" ] && break 2
    fi
  done
done
exit $status
