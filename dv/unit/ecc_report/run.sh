#!/usr/bin/env bash
# Builds and runs the ECC record unit testbench on three lane widths, then the whole collar with and without ECC.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
rtl=$root/rtl
out=${BUILD_DIR:-$root/build}/unit_ecc_report
# BENCHES names the benches to run, by default both
benches=${BENCHES:-tb_amb_ecc_report tb_amb_ecc_collar}
status=0

report_sources=(-F "$rtl/pkg/pkg.f" "$rtl/collar/amb_ecc_report.sv" "$here/tb_amb_ecc_report.sv")
collar_sources=(
  -F "$rtl/pkg/pkg.f" -F "$rtl/common/common.f" -F "$rtl/collar/collar.f"
  "$root/dv/unit/collar/amb_collar_tb_sram.sv" "$here/tb_amb_ecc_collar.sv"
)

# The testbench is not held to the RTL lint rules, so its warnings stay in the build log. The
# benches run in seconds, so their C++ compiles unoptimised.
run() {
  local top=$1 shape=$2 seed=$3
  shift 3
  [[ " $benches " == *" $top "* ]] || return 0
  local dir="$out/${top}_s${shape}"
  if ! amb_unit_build "$dir" "$top" -O0 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -GSHAPE_SEL="$shape" "$@"; then
    echo "FAIL $top shape $shape: $amb_unit_error"
    status=1
    return
  fi
  local sim_rc=0
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS $top shape $shape: $(grep -m1 '^TEST PASSED' "$dir/run.log")"
  else
    echo "FAIL $top shape $shape (exit $sim_rc): $(grep -m1 -E '^TEST FAILED|ERROR|%Error' "$dir/run.log")"
    status=1
  fi
}

# Shapes of the record bench: one 64-bit lane, six 16-bit lanes, one 128-bit lane. Shapes of the
# collar bench: 64x22 SP, 128x44 1R1W with two lanes, 64x16 SP without ECC.
for config in "0 1" "1 2" "2 3"; do
  read -r shape seed <<<"$config"
  run tb_amb_ecc_report "$shape" "$seed" -GSEED="$seed" "${report_sources[@]}"
  [ -n "${FAIL_FAST:-}" ] && [ $status -ne 0 ] && exit $status
done
for shape in 0 1 2; do
  run tb_amb_ecc_collar "$shape" 1 "${collar_sources[@]}"
  [ -n "${FAIL_FAST:-}" ] && [ $status -ne 0 ] && exit $status
done
exit $status
