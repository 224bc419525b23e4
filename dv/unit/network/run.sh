#!/usr/bin/env bash
# Builds and runs the access network's SVA bench, the twin of the network proofs, with the RTL's own assertions.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_network
status=0

sources=(
  "$rtl/pkg/amb_pkg.sv" "$rtl/common/amb_sync.sv" "$rtl/hub/amb_sib.sv"
  "$rtl/hub/amb_tap_network.sv" "$rtl/hub/amb_tap.sv" "$root/dv/formal/network/amb_net_formal.sv"
  "$root/dv/formal/network/tb_amb_net_sva.sv"
)

# Each line: collars, REG_ACCESS width, STATUS width, seed. The proofs' small network first, then
# two banks with the shipped register widths.
for config in "2 10 2 21" "9 58 32 22"; do
  read -r collars access status_w seed <<<"$config"
  dir="$out/n${collars}_a$access"
  if ! amb_unit_build "$dir" tb_amb_net_sva -O0 -Wno-fatal \
    -GNUM_COLLARS="$collars" -GACCESS_W="$access" -GSTATUS_W="$status_w" -GSEED="$seed" \
    "${sources[@]}"; then
    echo "FAIL network unit n$collars a$access: $amb_unit_error"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
    continue
  fi
  sim_rc=0
  "$dir/obj/tb" >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS network unit n$collars a$access: $(sed -n 's/^TEST PASSED [^:]*: //p' "$dir/run.log")"
  else
    echo "FAIL network unit n$collars a$access (exit $sim_rc): $(grep -m1 -E '^TEST FAILED|%Error|Assertion' "$dir/run.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
  fi
done
exit $status
