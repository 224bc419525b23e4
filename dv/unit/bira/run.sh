#!/usr/bin/env bash
# Builds and runs the redundancy analysis unit testbench.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_bira

# The testbench is not held to the RTL lint rules, so its warnings stay in the build log.
if ! amb_unit_build "$out" tb_amb_bira -O0 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -F "$rtl/pkg/pkg.f" "$rtl/common/amb_ram_1r1w.sv" \
  "$rtl/collar/amb_addr_scramble.sv" "$rtl/collar/amb_bira_table.sv" "$rtl/collar/amb_bira_alloc.sv" \
  "$rtl/collar/amb_bira_check.sv" "$rtl/collar/amb_bira_rowcol.sv" "$rtl/collar/amb_bira.sv" \
  "$here/tb_amb_bira_harness.sv" "$here/tb_amb_bira.sv"; then
  echo "FAIL tb_amb_bira: $amb_unit_error"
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
