#!/usr/bin/env bash
# Verilator -Wall, with DFG on and off, and slang on every build of the whole design.
set -u -o pipefail
cd "$(dirname "$0")/.."

BUILDS="${BUILDS:-0 1 2 3 4}"
BUILD_DIR="${BUILD_DIR:-build}"
log_dir="$BUILD_DIR/lint"
mkdir -p "$log_dir"

status=0
for build in $BUILDS; do
  # With DFG on, Verilator folds some false loops away that it reports with DFG off
  for dfg in on off; do
    log="$log_dir/verilator_${build}_dfg_$dfg.log"
    options=()
    [ "$dfg" = off ] && options=(-fno-dfg)
    if verilator --lint-only -Wall "${options[@]}" --top-module amb_top -GBUILD="$build" \
      syn/lint_waivers.vlt -F rtl/amb.f >"$log" 2>&1; then
      echo "PASS lint verilator build $build dfg $dfg"
    else
      echo "FAIL lint verilator build $build dfg $dfg (log: $log)"
      grep -E '^%(Warning|Error)' "$log" | head -n 20
      status=1
    fi
  done

  log="$log_dir/slang_$build.log"
  if slang --top amb_top -G BUILD="$build" -Wunassigned-variable -F rtl/amb.f >"$log" 2>&1 &&
    grep -q 'Build succeeded: 0 errors, 0 warnings' "$log"; then
    echo "PASS lint slang build $build"
  else
    echo "FAIL lint slang build $build (log: $log)"
    grep -E 'error|warning' "$log" | head -n 20
    status=1
  fi
done

exit "$status"
