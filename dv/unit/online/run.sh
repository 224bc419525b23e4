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
# tb_amb_online builds, by default all eight, for example HARNESSES="dual1 ecc_sp". The bench
# matches the names against its own harness table and stops its build on a name it lacks.
benches=${BENCHES:-tb_amb_online tb_amb_online_ctrl}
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

# HARNESS SELECTION
# Without HARNESSES the parameter keeps its default, so that make test and the mutant runner
# build the same C++. A name goes into a Verilator string parameter, so only word characters pass.
if [ -n "${HARNESSES:-}" ]; then
  read -r -a harness_names <<<"$HARNESSES"
  if [ "${#harness_names[@]}" -eq 0 ]; then
    echo "FAIL HARNESSES names no harness"
    exit 1
  fi
  for name in "${harness_names[@]}"; do
    if ! [[ "$name" =~ ^[a-z0-9_]+$ ]]; then
      echo "FAIL HARNESSES: '$name' is no harness name"
      exit 1
    fi
  done
  if ! [[ " $benches " == *" tb_amb_online "* ]]; then
    echo "FAIL HARNESSES is set, but BENCHES leaves out tb_amb_online"
    exit 1
  fi
  port_sources=(-GHARNESSES="\"${harness_names[*]}\"" "${port_sources[@]}")
  echo "tb_amb_online harnesses: ${harness_names[*]}"
fi

# The testbench is not held to the RTL lint rules, so its warnings stay in the build log. The
# benches run in seconds, so their C++ compiles unoptimised.
run() {
  local top=$1
  shift
  [[ " $benches " == *" $top "* ]] || return 0
  local dir=$out/$top
  if ! amb_unit_build "$dir" "$top" -O0 -Wno-fatal -Wno-lint -Wno-style -Werror-USERFATAL \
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
