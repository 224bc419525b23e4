#!/usr/bin/env bash
# Builds and runs the collar unit testbenches: the port datapath on ten shapes, then the whole collar.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_collar
seed=${SEED:-1}
status=0
# BENCHES names the benches to run, by default all of them
benches=${BENCHES:-tb_amb_collar_port tb_amb_collar}

port_sources=(
  "$rtl/collar/amb_addr_scramble.sv" "$rtl/collar/amb_repair_steer.sv"
  "$rtl/collar/amb_word_cam.sv" "$rtl/collar/amb_ecc_enc.sv" "$rtl/collar/amb_ecc_dec.sv"
  "$rtl/collar/amb_scrub.sv" "$rtl/collar/amb_transparent.sv" "$rtl/collar/amb_collar_ecc.sv"
  "$rtl/collar/amb_collar_port.sv"
  "$rtl/collar/amb_compare.sv" "$here/amb_ecc_ref_pkg.sv"
  "$rtl/collar/amb_fail_capture.sv" "$here/amb_collar_tb_sram.sv"
  "$here/tb_amb_collar_port_harness.sv" "$here/tb_amb_collar_port.sv"
)
collar_sources=(
  -F "$rtl/common/common.f" -F "$rtl/collar/collar.f" "$here/amb_collar_tb_sram.sv"
  "$here/tb_amb_collar_harness.sv" "$here/tb_amb_collar.sv"
)

# The testbench is not held to the RTL lint rules, so its warnings stay in the build log. The
# benches run in seconds, so their C++ compiles unoptimised.
run() {
  local top=$1
  shift
  [[ " $benches " == *" $top "* ]] || return 0
  local dir=$out/$top
  if ! amb_unit_build "$dir" "$top" -O0 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -F rtl/pkg/pkg.f "$@"; then
    echo "FAIL $top: $amb_unit_error"
    status=1
    return
  fi
  sim_rc=0
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^PASS $top" "$dir/run.log"; then
    echo "PASS $top"
  else
    echo "FAIL $top (exit $sim_rc): $(grep -m1 -E '^FAIL|ERROR|%Error' "$dir/run.log")"
    status=1
  fi
}

# FAIL_FAST stops at the first failing bench.
run tb_amb_collar_port "${port_sources[@]}"
[ -n "${FAIL_FAST:-}" ] && [ $status -ne 0 ] && exit $status
run tb_amb_collar "${collar_sources[@]}"
exit $status
