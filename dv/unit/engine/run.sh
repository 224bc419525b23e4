#!/usr/bin/env bash
# Builds and runs the engine unit testbench over shapes from the builds. Arguments go to the
# simulation, for example +only=64x8 to run one shape.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out=${BUILD_DIR:-$root/build}/unit_engine
if ! amb_unit_build "$out" amb_engine_tb -O1 -Wno-fatal -Wno-lint -Wno-style \
  -F rtl/pkg/pkg.f rtl/collar/amb_addr_scramble.sv -F rtl/collar/engine.f \
  -F dv/unit/engine/tb.f; then
  echo "FAIL engine unit: $amb_unit_error"
  exit 1
fi
sim_rc=0
"$out/obj/tb" "$@" >"$out/run.log" 2>&1 || sim_rc=$?
grep -E '\] (ERROR|.* (pass|FAIL):)' "$out/run.log"
if [ "$sim_rc" = 0 ] && grep -q "^amb_engine_tb: PASS" "$out/run.log"; then
  echo "PASS engine unit"
else
  echo "FAIL engine unit (exit $sim_rc): $(grep -m1 -E 'ERROR|%Error|%Fatal' "$out/run.log")"
  exit 1
fi
