#!/usr/bin/env bash
# Builds and runs the engine unit testbench over shapes from the builds. Arguments go to the
# simulation, for example +only=64x8 to run one shape.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_engine
mkdir -p "$out"
if ! verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
  --top-module amb_engine_tb -Mdir "$out/obj" -o amb_engine_tb \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
  -F "$root/rtl/pkg/pkg.f" "$root/rtl/collar/amb_addr_scramble.sv" -F "$root/rtl/collar/engine.f" \
  -F "$here/tb.f" >"$out/build.log" 2>&1; then
  echo "FAIL engine unit: $(grep -m1 -E '%Error|error:' "$out/build.log")"
  exit 1
fi
sim_rc=0
"$out/obj/amb_engine_tb" "$@" >"$out/run.log" 2>&1 || sim_rc=$?
grep -E '\] (ERROR|.* (pass|FAIL):)' "$out/run.log"
if [ "$sim_rc" = 0 ] && grep -q "^amb_engine_tb: PASS" "$out/run.log"; then
  echo "PASS engine unit"
else
  echo "FAIL engine unit (exit $sim_rc): $(grep -m1 -E 'ERROR|%Error|%Fatal' "$out/run.log")"
  exit 1
fi
