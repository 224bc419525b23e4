#!/usr/bin/env bash
# Builds and runs the repair chain and fuse controller bench on builds 0, 3 and 4.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_repair
seed=${SEED:-1}
builds=${REPAIR_BUILDS:-"0 3 4"}
status=0

sources=(
  "$rtl/pkg/amb_pkg.sv" "$rtl/collar/amb_repair_reg.sv" "$rtl/collar/amb_repair_steer.sv"
  "$rtl/collar/amb_word_cam.sv" "$rtl/hub/amb_crc32.sv" "$rtl/hub/amb_fuse_ctrl.sv"
  "$rtl/hub/amb_fuse_load.sv" "$rtl/hub/amb_fuse_program.sv" "$rtl/hub/amb_repair_ctrl.sv"
  "$root/dv/mem/amb_fuse_model.sv" "$here/tb_repair_steer_check.sv" "$here/tb_amb_repair.sv"
)

# The testbench is not held to the RTL lint rules, so its warnings stay in the build log. The C++
# compile takes nearly all of the bench's time, so it is unoptimised.
for build in $builds; do
  dir=$out/build$build
  if ! amb_unit_build "$dir" tb_amb_repair -O0 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -GBUILD="$build" "${sources[@]}"; then
    echo "FAIL tb_amb_repair build $build: $amb_unit_error"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
    continue
  fi
  sim_rc=0
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" >"$dir/run.log" 2>&1 || sim_rc=$?
  grep '^INFO' "$dir/run.log"
  if [ "$sim_rc" = 0 ] && grep -q "^PASS tb_amb_repair build $build" "$dir/run.log"; then
    echo "PASS tb_amb_repair build $build"
  else
    echo "FAIL tb_amb_repair build $build (exit $sim_rc): $(grep -m1 -E '^FAIL|ERROR|%Error' "$dir/run.log")"
    status=1
    [ -n "${FAIL_FAST:-}" ] && break
  fi
done
exit $status
