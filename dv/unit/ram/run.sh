#!/usr/bin/env bash
# Builds and runs the RAM wrapper bench, macro mapping against the behavioural array.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out=${BUILD_DIR:-$root/build}/unit_ram
status=0
models=("$here/amb_regfile_model.sv" "$here"/fakeregfile_*.sv)
# Each line: depth, width, seed. The first is the failure FIFO; the others take the 32-word
# macro, a single 128-word bank, and two and four banks.
for config in "64 195 1" "32 150 2" "128 40 3" "256 70 4" "512 100 5"; do
  read -r depth width seed <<<"$config"
  dir="$out/d${depth}_w${width}"
  # The bench builds under -Wall without -Wno-fatal, so a lint warning in the wrapper or the
  # macro models fails it.
  if ! amb_unit_build "$dir" tb_amb_ram_1r1w -Os -Wall -Wno-DECLFILENAME +define+AMB_RAM_MACROS \
    -GDEPTH="$depth" -GWIDTH="$width" -GSEED="$seed" \
    "$root/rtl/common/amb_ram_1r1w.sv" "${models[@]}" "$here/tb_amb_ram_1r1w.sv"; then
    echo "FAIL ram unit ${depth}x${width}: $(grep -m1 -E '%Error|%Warning|error:' "$dir/build.log")"
    status=1
    continue
  fi
  sim_rc=0
  "$dir/obj/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || sim_rc=$?
  if [ "$sim_rc" = 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "PASS ram unit ${depth}x${width}: $(sed -n 's/^TEST PASSED [^:]*: //p' "$dir/run.log")"
  else
    echo "FAIL ram unit ${depth}x${width} (exit $sim_rc): $(grep -m1 -E '^TEST FAILED|ERROR|%Error' "$dir/run.log")"
    status=1
  fi
done
exit $status
