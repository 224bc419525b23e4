#!/usr/bin/env bash
# Builds and runs the self-test of the reference model, the SRAM model and the fuse model.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out=${BUILD_DIR:-$root/build}/unit_model

# No mutant row runs the self-test, so its C++ is one file of each kind. At -O1 its build and run
# took 37 CPU seconds against 41 at -O0, where the run alone took 11 instead of 1.
if ! amb_unit_build "$out" amb_model_selftest -O1 --output-groups 1 -Wno-fatal --timescale 1ps/1ps \
  -F rtl/pkg/pkg.f +incdir+dv/model -F dv/model/model.f dv/mem/amb_sram_model.sv \
  dv/mem/amb_fuse_model.sv dv/model/amb_model_selftest.sv; then
  echo "FAIL amb_model_selftest build: $amb_unit_error"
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
