#!/usr/bin/env bash
# Builds and runs the online test benches: the collar port with its transparent engine, then the hub controller.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_online
seed=${SEED:-1}
# BENCHES names the benches to run, by default both. HARNESSES names the port shapes that
# tb_amb_online builds, by default all eight, for example HARNESSES="dual1 ecc_sp".
benches=${BENCHES:-tb_amb_online tb_amb_online_ctrl}
harness_names=(sp1 sp2 dual1 dual2 ecc_sp ecc_dual ecc_whole ecc_whole2)
status=0

port_sources=(
  "$rtl/collar/amb_addr_scramble.sv" "$rtl/collar/amb_repair_steer.sv"
  "$rtl/collar/amb_word_cam.sv" "$rtl/collar/amb_ecc_enc.sv" "$rtl/collar/amb_ecc_dec.sv"
  "$rtl/collar/amb_scrub.sv" "$rtl/collar/amb_transparent.sv" "$rtl/collar/amb_collar_ecc.sv"
  "$rtl/collar/amb_collar_port.sv"
  "$root/dv/unit/collar/amb_ecc_ref_pkg.sv" "$here/amb_online_tb_sram.sv"
  "$here/tb_amb_online_harness.sv" "$here/tb_amb_online.sv"
)
ctrl_sources=("$rtl/hub/amb_online.sv" "$here/tb_amb_online_ctrl.sv")

# HARNESS MASK
# Without HARNESSES the parameter keeps its default, so that make test and the mutant runner
# build the same C++.
if [ -n "${HARNESSES:-}" ]; then
  mask=0
  for name in $HARNESSES; do
    bit=-1
    for i in "${!harness_names[@]}"; do
      [ "${harness_names[$i]}" = "$name" ] && bit=$i
    done
    if [ "$bit" -lt 0 ]; then
      echo "FAIL HARNESSES: no harness '$name' (one of ${harness_names[*]})"
      exit 1
    fi
    mask=$((mask | (1 << bit)))
  done
  port_sources=(-GHARNESS_MASK="$mask" "${port_sources[@]}")
  echo "tb_amb_online harnesses: $HARNESSES"
fi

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
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" >"$dir/run.log" 2>&1 || sim_rc=$?
  grep -E "worst|passes|seed|stuck" "$dir/run.log" | sed 's/^/  /'
  if [ "$sim_rc" = 0 ] && grep -q "^PASS $top" "$dir/run.log"; then
    echo "PASS $top"
  else
    echo "FAIL $top (exit $sim_rc): $(grep -m1 -E '^FAIL|ERROR|%Error' "$dir/run.log")"
    status=1
  fi
}

run tb_amb_online "${port_sources[@]}"
if [ -z "${FAIL_FAST:-}" ] || [ "$status" -eq 0 ]; then
  run tb_amb_online_ctrl "${ctrl_sources[@]}"
fi
exit $status
