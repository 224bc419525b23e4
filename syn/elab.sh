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
passed=0
failed=0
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
    passed=$((passed + 1))
  else
    echo "FAIL elab build $build (log: $log)"
    grep -E 'ERROR|[Ee]rror:|Latch inferred|logic loop|conflicting drivers|has no driver|Found [1-9][0-9]* SCCs\.' "$log" |
      head -n 20
    failed=$((failed + 1))
    status=1
  fi
done

# RESET CROSSINGS
# Each reset asserts asynchronously to the other domain's clock. In the TCK domain the core reset
# (the output of the bridge's reset synchronizer) may drive asynchronous reset pins and the data
# input of one flop, the bridge's core_live, and no logic, so that a reset near a TCK edge can
# never reach two flops by paths of different delay. trst_n drives asynchronous reset pins only.
# Every TCK flop sits in the hub, so the check takes the hub of the default and the layout build.
# read_slang builds every flop as a $dff or an $aldff (the reset on ALOAD, its value on AD) with
# enables and synchronous resets as logic ahead of D, so a flop reaches these wires only through
# D or ALOAD, and the check fails on any other flop kind rather than miss a pin.
for build in $BUILDS; do
  case "$build" in
    0 | 5) ;;
    *) continue ;;
  esac
  log="$log_dir/resets_$build.log"
  rm -f "$log_dir/resets_$build.cells"
  script="read_slang --ignore-assertions --top amb_pnr_hub -G BUILD=$build -F rtl/amb.f -F rtl/pnr/pnr.f
hierarchy -check -top amb_pnr_hub
flatten
opt_clean
splitnets
opt_clean
select -assert-none t:\$*dff* t:\$*dlatch* t:\$*sr* %u %u t:\$dff t:\$aldff %u %d
select -set core_reset w:u_hub.u_tap_bridge.u_tck_core_reset.stage[1]
select -assert-count 1 @core_reset
select -set core_logic @core_reset %co1 t:* %i t:\$*dff* %d
select -set core_data @core_reset %co1:+[D] t:\$*dff* %i
select -set trst_logic w:trst_n %co1 t:* %i t:\$*dff* %d
tee -o $log_dir/resets_$build.cells select -list @core_logic @trst_logic %u
select -assert-none @core_logic
select -assert-count 1 @core_data
select -assert-count 1 @core_data %co1:+[Q] w:u_hub.u_tap_bridge.core_live %i
select -assert-any w:trst_n %co1 t:\$*dff* %i
select -assert-none w:trst_n %co1:+[D] t:\$*dff* %i
select -assert-none @trst_logic"
  if yosys -q -l "$log" -p "$script" >/dev/null 2>&1; then
    echo "PASS elab reset crossings build $build"
    passed=$((passed + 1))
  else
    echo "FAIL elab reset crossings build $build (log: $log)"
    grep -E 'ERROR|[Ee]rror:' "$log" | head -n 5
    head -n 20 "$log_dir/resets_$build.cells" 2>/dev/null
    failed=$((failed + 1))
    status=1
  fi
done

echo "$passed passed, $failed failed"
exit "$status"
