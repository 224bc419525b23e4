#!/usr/bin/env bash
# Verilator -Wall, with DFG on and off, and slang on every build of the whole design.
set -u -o pipefail
cd "$(dirname "$0")/.."

BUILDS="${BUILDS:-0 1 2 3 4 5 6}"
BUILD_DIR="${BUILD_DIR:-build}"
log_dir="$BUILD_DIR/lint"
mkdir -p "$log_dir"

# The layout build (5) is the wrapper with the platform macros, whose models stand in for them.
status=0
for build in $BUILDS; do
  top=amb_top
  files=(-F rtl/amb.f)
  if [ "$build" = 5 ]; then
    top=amb_pnr_top
    files+=(-F rtl/pnr/pnr.f -F dv/mem/macros.f)
  fi

  # With DFG on, Verilator folds some false loops away that it reports with DFG off
  for dfg in on off; do
    log="$log_dir/verilator_${build}_dfg_$dfg.log"
    options=()
    [ "$dfg" = off ] && options=(-fno-dfg)
    if verilator --lint-only -Wall "${options[@]}" --top-module "$top" -GBUILD="$build" \
      syn/lint_waivers.vlt "${files[@]}" >"$log" 2>&1; then
      echo "PASS lint verilator build $build dfg $dfg"
    else
      echo "FAIL lint verilator build $build dfg $dfg (log: $log)"
      grep -E '^%(Warning|Error)' "$log" | head -n 20
      status=1
    fi
  done

  log="$log_dir/slang_$build.log"
  if slang --top "$top" -G BUILD="$build" -Wunassigned-variable "${files[@]}" >"$log" 2>&1 &&
    grep -q 'Build succeeded: 0 errors, 0 warnings' "$log"; then
    echo "PASS lint slang build $build"
  else
    echo "FAIL lint slang build $build (log: $log)"
    grep -E 'error|warning' "$log" | head -n 20
    status=1
  fi
done

exit "$status"
