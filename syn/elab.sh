#!/usr/bin/env bash
# Yosys elaboration of the whole design per build, failing on latches, loops and bad drivers.
set -u -o pipefail
cd "$(dirname "$0")/.."

BUILDS="${BUILDS:-0 1 2 3 4 5 6}"
BUILD_DIR="${BUILD_DIR:-build}"
log_dir="$BUILD_DIR/elab"
mkdir -p "$log_dir"

# Assertions are checked in simulation, because read_slang takes only single-expression properties.
# read_slang turns an inferred latch into a loop through a multiplexer, so the loop checks find it.
# A variable that nothing assigns reads as x here, and lint reports it instead.
# read_slang lowers every process itself and folds constants after it, so a second proc pass only
# repeats that work. The script asserts that no process is left instead.
# The layout build (5) is the wrapper with the platform macros, whose models stand in for them.
status=0
for build in $BUILDS; do
  log="$log_dir/yosys_$build.log"
  top=amb_top
  files="-F rtl/amb.f"
  macros=""
  if [ "$build" = 5 ]; then
    top=amb_pnr_top
    files="$files -F rtl/pnr/pnr.f"
    macros="read_verilog -sv -lib $(sed 's|^|dv/mem/|' dv/mem/macros.f | grep fake | tr '\n' ' ')"
  fi
  script="$macros
read_slang --ignore-assertions --top $top -G BUILD=$build $files
hierarchy -check -top $top
select -assert-none p:*
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
scc -select
select -assert-none %
select -clear
check -nolatches -assert
stat"
  if yosys -q -l "$log" -p "$script" >/dev/null 2>&1; then
    echo "PASS elab build $build"
  else
    echo "FAIL elab build $build (log: $log)"
    grep -E 'ERROR|[Ee]rror:|Latch inferred|logic loop|conflicting drivers|has no driver|Found [1-9][0-9]* SCCs\.' "$log" |
      head -n 20
    status=1
  fi
done

exit "$status"
