#!/usr/bin/env bash
# Builds and runs the engine unit testbench over shapes from the builds. Arguments go to the
# simulation, for example +only=64x8 to run one shape.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_engine
mkdir -p "$out"
# From the tree root on relative paths, one compile per file, and stopped at the first error
# (AMB_FAIL_FAST, which a passing run never reaches): make mutants then builds the same C++ in its
# copy of the tree and takes what a mutant leaves unchanged from the compiler cache.
if ! (cd "$root" && verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint \
  -Wno-style --top-module amb_engine_tb -Mdir "$out/obj" -o amb_engine_tb \
  --output-groups 0 +define+AMB_FAIL_FAST -MAKEFLAGS OPT_FAST=-O1 \
  -F rtl/pkg/pkg.f rtl/collar/amb_addr_scramble.sv -F rtl/collar/engine.f \
  -F dv/unit/engine/tb.f) >"$out/build.log" 2>&1; then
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
