#!/usr/bin/env bash
# Builds and runs the self-test of the reference model, the SRAM model and the fuse model.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_model
jobs=${JOBS:-2}
mkdir -p "$out"

# The self-test runs in seconds, so its C++ compiles unoptimised.
if ! verilator --binary --timing --assert -Wno-fatal --timescale 1ps/1ps \
  --top-module amb_model_selftest -F "$root/rtl/pkg/pkg.f" +incdir+"$root/dv/model" \
  -F "$root/dv/model/model.f" "$root/dv/mem/amb_sram_model.sv" "$root/dv/mem/amb_fuse_model.sv" \
  "$root/dv/model/amb_model_selftest.sv" -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
  --build-jobs "$jobs" -Mdir "$out/obj" -o tb >"$out/build.log" 2>&1; then
  echo "FAIL amb_model_selftest build: $(grep -m1 -E '%Error|error:' "$out/build.log")"
  exit 1
fi
sim_rc=0
"$out/obj/tb" +verilator+seed+1 +verilator+rand+reset+2 >"$out/run.log" 2>&1 || sim_rc=$?
if [ "$sim_rc" = 0 ] && grep -q "^PASS amb_model_selftest" "$out/run.log" && ! grep -q -E '^FAIL|%Error|%Fatal' "$out/run.log"; then
  echo "PASS amb_model_selftest"
else
  echo "FAIL amb_model_selftest (exit $sim_rc): $(grep -m1 -E '^FAIL|%Error|%Fatal' "$out/run.log")"
  exit 1
fi
