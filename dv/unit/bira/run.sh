#!/usr/bin/env bash
# Builds and runs the redundancy analysis unit testbench.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_bira
jobs=${JOBS:-2}
mkdir -p "$out"

# The testbench is not held to the RTL lint rules, so its warnings stay in the build log.
# From the tree root on relative paths, one compile per file: make mutants then builds the same
# C++ in its copy of the tree and takes what a mutant leaves unchanged from the compiler cache.
if ! (cd "$root" && rtl=rtl here=dv/unit/bira &&
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --build-jobs "$jobs" -MAKEFLAGS OPT_FAST=-O0 \
  --output-groups 0 --top-module tb_amb_bira \
  -Mdir "$out/obj" -o tb -F "$rtl/pkg/pkg.f" "$rtl/common/amb_ram_1r1w.sv" \
  "$rtl/collar/amb_addr_scramble.sv" "$rtl/collar/amb_bira_table.sv" "$rtl/collar/amb_bira_alloc.sv" \
  "$rtl/collar/amb_bira_check.sv" "$rtl/collar/amb_bira_rowcol.sv" "$rtl/collar/amb_bira.sv" \
  "$here/tb_amb_bira_harness.sv" "$here/tb_amb_bira.sv") \
  >"$out/build.log" 2>&1; then
  echo "FAIL tb_amb_bira: $(grep -m1 -E '%Error|error:' "$out/build.log")"
  exit 1
fi
sim_rc=0
"$out/obj/tb" +verilator+seed+1 +verilator+rand+reset+2 >"$out/run.log" 2>&1 || sim_rc=$?
grep -E '^(pass|ERROR)|maps,' "$out/run.log" | head -n 200
if [ "$sim_rc" = 0 ] && grep -q "^PASS tb_amb_bira" "$out/run.log"; then
  echo "PASS tb_amb_bira"
else
  echo "FAIL tb_amb_bira (exit $sim_rc): $(grep -m1 -E '^FAIL|ERROR|%Error|%Fatal' "$out/run.log")"
  exit 1
fi
