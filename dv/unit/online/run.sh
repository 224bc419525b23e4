#!/usr/bin/env bash
# Builds and runs the online test benches: the collar port with its transparent engine, then the hub controller.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_online
jobs=${JOBS:-2}
seed=${SEED:-1}
# BENCHES names the benches to run, by default both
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

# The testbench is not held to the RTL lint rules, so its warnings stay in the build log. The
# benches run in seconds, so their C++ compiles unoptimised.
# From the tree root on relative paths, one compile per file, and stopped at the first error
# (AMB_FAIL_FAST, which a passing run never reaches): make mutants then builds the same C++ in its
# copy of the tree and takes what a mutant leaves unchanged from the compiler cache.
run() {
  local top=$1
  shift
  [[ " $benches " == *" $top "* ]] || return 0
  local dir=$out/$top
  mkdir -p "$dir"
  if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --build-jobs "$jobs" --top-module "$top" \
    -MAKEFLAGS OPT_FAST=-O0 --output-groups 0 +define+AMB_FAIL_FAST \
    -Mdir "$dir/obj" -o tb -F rtl/pkg/pkg.f "${@#"$root"/}") >"$dir/build.log" 2>&1; then
    echo "FAIL $top: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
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
