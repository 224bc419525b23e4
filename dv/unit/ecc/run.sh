#!/usr/bin/env bash
# Builds and runs the SECDED encoder and decoder bench for each lane width with two lanes.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_ecc
status=0

sources=(
  "$rtl/pkg/amb_pkg.sv" "$rtl/pkg/amb_ecc_pkg.sv" "$rtl/collar/amb_ecc_enc.sv"
  "$rtl/collar/amb_ecc_dec.sv" "$root/dv/formal/ecc/amb_ecc_check.sv" "$here/tb_amb_ecc.sv"
)

# Each line: lane width, lanes, seed
for config in "16 2 1" "32 2 2" "64 2 3" "128 2 4"; do
  read -r width lanes seed <<<"$config"
  dir="$out/d${width}_l${lanes}"
  # The bench is not held to the RTL lint rules, so its warnings stay in the build log.
  if ! amb_unit_build "$dir" tb_amb_ecc -O0 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -GWIDTH="$width" -GLANES="$lanes" -GSEED="$seed" "${sources[@]}"; then
    echo "FAIL ecc unit d$width lanes $lanes: $amb_unit_error"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
    continue
  fi
  sim_rc=0
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS ecc unit d$width lanes $lanes: $(sed -n 's/^TEST PASSED [^:]*: //p' "$dir/run.log")"
  else
    echo "FAIL ecc unit d$width lanes $lanes (exit $sim_rc): $(grep -m1 -E '^TEST FAILED|%Error|Assertion' "$dir/run.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
  fi
done
exit $status
