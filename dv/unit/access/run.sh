#!/usr/bin/env bash
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="${BUILD_DIR:-$root/build}/unit_access"
builds="${BUILDS:-0 1 4}"
status=0
for build in $builds; do
  dir="$out/build$build"
  mkdir -p "$dir"
  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -GBUILD="$build" --top-module tb_access -Mdir "$dir" -o tb_access \
    "$root/rtl/pkg/amb_pkg.sv" -F "$root/rtl/hub/access.f" "$here/tb_access.sv" > "$dir/build.log" 2>&1 \
    || { echo "FAIL tb_access build $build: compile, see $dir/build.log"; status=1; continue; }
  "$dir/tb_access" | tee "$dir/run.log" | grep -E "^(PASS|FAIL)|ERROR|Assertion" || true
  grep -q "^PASS" "$dir/run.log" || status=1
done
exit $status
