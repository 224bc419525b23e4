#!/usr/bin/env bash
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$(pwd)

BUILD="${BUILD:-0}"
SYNTH_UNIT="${SYNTH_UNIT:-top}"
BUILD_DIR="${BUILD_DIR:-build}"
JOBS="${JOBS:-$(nproc)}"
DESIGN_CONFIG="${DESIGN_CONFIG:-$root/syn/asap7/config.mk}"
PATHS="${PATHS:-10}"

# The hub alone is amb_pnr_hub of build BUILD, with its collar ports under the SDC port delays, and
# collar n alone is amb_synth_collar with the link and the macro ports at its boundary.
# DECODE_PATH names the collar whose decoder path is reported and must be met: collar 0 of the
# default build, the collar of a collar unit, or none.
case "$SYNTH_UNIT" in
  top)
    work=$(realpath -m "$BUILD_DIR/synth/b$BUILD")
    nick=amb_top_b$BUILD
    lists=(rtl/amb.f)
    decode_default=none
    [ "$BUILD" = 0 ] && decode_default=0
    ;;
  hub)
    work=$(realpath -m "$BUILD_DIR/synth/hub_b$BUILD")
    nick=amb_hub_b$BUILD
    lists=(rtl/amb.f rtl/pnr/pnr.f)
    decode_default=none
    ;;
  collar[0-9] | collar[1-5][0-9] | collar6[0-3])
    work=$(realpath -m "$BUILD_DIR/synth/${SYNTH_UNIT}_b$BUILD")
    nick=amb_${SYNTH_UNIT}_b$BUILD
    lists=(rtl/amb.f rtl/pnr/pnr.f)
    decode_default=${SYNTH_UNIT#collar}
    ;;
  *)
    echo "FAIL synth: SYNTH_UNIT=$SYNTH_UNIT is none of top, hub, collar0 to collar63"
    exit 1
    ;;
esac
DECODE_PATH="${DECODE_PATH:-$decode_default}"
DECODE_REGISTER="${DECODE_REGISTER:-u_collar.u_port.g_ecc.u_ecc.rd_data}"
case "$SYNTH_UNIT:$DECODE_PATH" in
  *:none) ;;
  top:[0-9] | top:[1-5][0-9] | top:6[0-3]) decode_prefix="^g_collar\\[$DECODE_PATH\\]\\." ;;
  collar*:"${SYNTH_UNIT#collar}") decode_prefix="^" ;;
  *)
    echo "FAIL synth: DECODE_PATH=$DECODE_PATH does not name a collar of $SYNTH_UNIT"
    exit 1
    ;;
esac
label="$SYNTH_UNIT build $BUILD"
if [ "${UNIT_STATS:-0}" = 1 ] && [ "$SYNTH_UNIT" != top ]; then
  echo "FAIL synth $label: UNIT_STATS=1 splits amb_top only"
  exit 1
fi
results="$work/results/asap7/$nick/base"
reports="$work/reports/asap7/$nick/base"
mkdir -p "$work"

# FILE LIST
# Paths in a list are relative to the list, and -F includes another list.
expand_list() {
  local list=$1
  local dir
  local line
  dir=$(dirname "$list")
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      '' | '#'* | '//'*) ;;
      '-F '*) expand_list "$dir/${line#-F }" || return 1 ;;
      -* | +*)
        echo "unsupported line in $list: $line" >&2
        return 1
        ;;
      *) realpath -e "$dir/$line" || return 1 ;;
    esac
  done <"$list"
}

: >"$work/amb_files.txt"
for list in "${lists[@]}"; do
  if ! expand_list "$list" >>"$work/amb_files.txt"; then
    echo "FAIL synth $label: $list does not expand"
    exit 1
  fi
done

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$DESIGN_CONFIG" WORK_HOME="$work" BUILD="$BUILD" \
    SYNTH_UNIT="$SYNTH_UNIT" NUM_CORES="$JOBS" "$@"
}

# SYNTHESIS
if ! flow synth >"$work/flow.log" 2>&1; then
  echo "FAIL synth $label (log: $work/flow.log)"
  grep -E 'ERROR|[Ee]rror:|error:' "$work/flow.log" | head -n 20

  # The flow's quiet log drops the front end's messages, so the failing step runs again in full.
  if grep -q 'Design elaboration failed' "$work/flow.log"; then
    flow YOSYS_FLAGS= synth >"$work/elaboration.log" 2>&1
    grep -E -A2 ': (error|warning):' "$work/elaboration.log" | head -n 30
  fi
  exit 1
fi

# STATIC TIMING
# Before placement every reset is one unbuffered net, so recovery and removal wait for layout, and
# the few data pins that sit on a reset net are left out and counted.
cat >"$work/timing.tcl" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc
set sta_recovery_removal_checks_enabled 0
set work $::env(TIMING_DIR)
set paths $::env(TIMING_PATHS)

set reset_nets [dict create]
foreach pin_name {RESETN SETN} {
  foreach net [get_nets -of_objects [get_pins -hierarchical -filter "lib_pin_name == $pin_name"]] {
    dict set reset_nets [get_full_name $net] $net
  }
}
set reset_data_pins 0
foreach net [dict values $reset_nets] {
  foreach pin [get_pins -of_objects $net -filter "direction == input"] {
    if {[lsearch -exact {RESETN SETN} [get_property $pin lib_pin_name]] < 0} {
      incr reset_data_pins
    }
  }
}
set_false_path -through [dict values $reset_nets]
puts "SECTION resets: [dict size $reset_nets] nets, $reset_data_pins data pins not timed"

puts "SECTION setup WC by clock"
report_checks -path_delay max -scenes WC -format slack_only
puts "SECTION hold BC by clock"
report_checks -path_delay min -scenes BC -format slack_only
puts "SECTION registers by clock: clk [llength [all_registers -clock clk]],\
  tck [llength [all_registers -clock tck]]"

# Endpoints by unit, from the instance path
set units {
  sequencer {^u_hub\.u_scheduler\.(g_slot|u_store)}
  scheduler {^u_hub\.u_scheduler\.}
  fail_fifo {^u_hub\.u_fail_fifo\.}
  access {^u_hub\.(u_tap|u_tap_network|u_tap_bridge|u_regs)\.}
  hub {^u_hub\.}
  link {^(g_collar\[[0-9]+\]\.)?u_link\.}
  engine {(^|\.)u_collar\.u_engine\.}
  port {(^|\.)u_collar\.u_port\.}
  compare {(^|\.)u_collar\.(u_compare|u_fail_capture)\.}
  collar {(^|\.)u_collar\.}
}
set members [dict create]
foreach cell [all_registers] {
  set name [get_full_name $cell]
  set unit other
  foreach {candidate pattern} $units {
    if {[regexp $pattern $name]} {
      set unit $candidate
      break
    }
  }
  dict lappend members $unit $cell
}
dict for {unit cells} $members {
  group_path -name $unit -to $cells
}
group_path -name outputs -to [all_outputs]

puts "SECTION setup WC by unit"
report_checks -path_delay max -scenes WC -format slack_only
report_checks -path_delay max -scenes WC -group_path_count $paths -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $work/setup_paths.rpt
report_checks -path_delay max -scenes WC -group_path_count 1000 -format end -digits 0 \
  > $work/setup_end.rpt
report_checks -path_delay min -scenes BC -group_path_count $paths -digits 0 > $work/hold_paths.rpt

# DECODER PATH
# From the main macro's read data (the mem_rsp inputs, under the SDC input delay) through the
# steering, the held-word select and the decoder to the collar's decoded read-data register
set decode_collar $::env(DECODE_PATH)
if {$decode_collar != "none"} {
  set register [string map {. \\. [ \\[ ] \\]} $::env(DECODE_REGISTER)]
  set pattern "$::env(DECODE_PREFIX)$register\[\\\[\$\]"
  set decode_cells {}
  foreach cell [all_registers] {
    if {[regexp $pattern [get_full_name $cell]]} {
      lappend decode_cells $cell
    }
  }
  set macro_ports [get_ports -quiet {mem_rsp[*]}]
  set decode_paths {}
  if {[llength $decode_cells] > 0 && [llength $macro_ports] > 0} {
    set decode_paths [find_timing_paths -from $macro_ports -to $decode_cells -path_delay max \
      -scenes WC -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
  }
  if {[llength $decode_paths] == 0} {
    puts "SECTION decode path collar $decode_collar missing: [llength $decode_cells] register bits,\
      [llength $macro_ports] macro read-data inputs, no timed path"
  } else {
    set path [lindex $decode_paths 0]
    puts [format "SECTION decode path collar %s slack %.1f from %s to %s, %d register bits" \
      $decode_collar [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [llength $decode_cells]]
    report_checks -from $macro_ports -to $decode_cells -path_delay max -scenes WC \
      -fields {fanout} -digits 0 > $work/decode_path.rpt
  }
}
puts "SECTION end"
EOF

rm -f "$work/decode_path.rpt"
if ! TIMING_DIR="$work" TIMING_PATHS="$PATHS" DECODE_PATH="$DECODE_PATH" \
  DECODE_PREFIX="${decode_prefix:-}" DECODE_REGISTER="$DECODE_REGISTER" \
  flow run RUN_SCRIPT="$work/timing.tcl" RUN_LOG_NAME_STEM=timing >"$work/timing.log" 2>&1; then
  echo "FAIL timing $label (log: $work/timing.log)"
  grep -E 'ERROR|[Ee]rror' "$work/timing.log" | head -n 20
  exit 1
fi

# SUMMARY
status=0
for section in 'SECTION resets' 'SECTION setup WC by clock' 'SECTION hold BC by clock' \
  'SECTION registers by clock' 'SECTION setup WC by unit' 'SECTION end'; do
  if ! grep -q "^$section" "$work/timing.log"; then
    echo "FAIL timing $label: '$section' missing (log: $work/timing.log)"
    status=1
  fi
done
cells=$(awk '/ cells$/ {print $1; exit}' "$reports/synth_stat.txt")
area=$(awk '/Chip area/ {print $NF; exit}' "$reports/synth_stat.txt")
if [ -z "$cells" ] || [ -z "$area" ]; then
  echo "FAIL synth $label: cell count or area missing from $reports/synth_stat.txt"
  status=1
fi
echo "$label: $cells cells, area $area um^2"
sed -n '/^SECTION resets/,/^SECTION end/p' "$work/timing.log" |
  grep -v -e '^SECTION end' -e '^-*$' -e '^Group' -e '^$'
echo "netlist $results/1_2_yosys.v"
echo "paths $work/setup_paths.rpt"
if [ -f "$work/decode_path.rpt" ]; then
  echo "decode path $work/decode_path.rpt"
fi

# VERDICT
# Setup at the slow corner fails the run. Hold before placement is reported only, because resets
# and clocks are ideal and unbuffered here and make pnr repairs and signs off hold.
# A collar unit has no TAP, so its only clock is clk.
clocks=2
case "$SYNTH_UNIT" in collar*) clocks=1 ;; esac
setup=$(sed -n '/^SECTION setup WC by clock/,/^SECTION hold/p' "$work/timing.log" |
  awk '$1 ~ /^(clk|tck)$/ && $2 ~ /^-?[0-9.]+$/ {print $1 " " $2}')
negative=$(echo "$setup" | awk '$2 + 0 < 0')
if [ "$(echo "$setup" | grep -c -E '^(clk|tck) ')" != "$clocks" ] ||
  ! echo "$setup" | grep -q '^clk '; then
  echo "FAIL timing $label: setup slack of clk or tck not found in $work/timing.log"
  status=1
elif [ -n "$negative" ]; then
  echo "FAIL timing $label: negative setup slack at WC: $negative"
  status=1
fi

# The decoder path must be found and met at WC.
if [ "$DECODE_PATH" != none ]; then
  decode=$(grep -m1 "^SECTION decode path collar $DECODE_PATH slack " "$work/timing.log")
  decode_slack=$(echo "$decode" | awk '{print $7}')
  if ! [[ "$decode_slack" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "FAIL timing $label: decoder path of collar $DECODE_PATH not found (register" \
      "$DECODE_REGISTER, log: $work/timing.log)"
    status=1
  elif awk -v slack="$decode_slack" 'BEGIN {exit !(slack < 0)}'; then
    echo "FAIL timing $label: negative setup slack at WC on the decoder path of collar" \
      "$DECODE_PATH: $decode_slack ps"
    status=1
  fi
fi

# UNIT STATISTICS
# The flat netlist keeps no hierarchy on its gates, so UNIT_STATS=1 maps the same elaborated
# design again with the hub, every collar and every link kept as modules, and the flow's own
# statistics then give cells and area per unit. No logic is optimized across those boundaries, so
# the unused bits of ports sized to the widest collar stay and the total comes out above the flat
# run's.
if [ "${UNIT_STATS:-0}" = 1 ]; then
  units="$work/units"
  unit_stat="$units/reports/asap7/amb_top_b$BUILD/base/synth_stat.txt"
  mkdir -p "$units"
  cp "$work/amb_files.txt" "$units/"
  echo 'setattr -mod -set keep_hierarchy 1 {amb_hub$amb_top.*} {amb_collar$amb_top.*} {amb_link$amb_top.*}' \
    >"$units/keep.tcl"
  expected=$(grep -c '^module \\amb_\(hub\|collar\|link\)\$amb_top\.' "$results/1_1_yosys_canonicalize.rtlil")
  if ! flow WORK_HOME="$units" SYNTH_CANONICALIZE_TCL="$units/keep.tcl" SYNTH_HIERARCHICAL=1 \
    SYNTH_MINIMUM_KEEP_SIZE=1000000000 synth >"$units/flow.log" 2>&1; then
    echo "FAIL unit statistics build $BUILD (log: $units/flow.log)"
    status=1
  elif [ "$(grep -c '^=== amb_[a-z]*\$amb_top\.' "$unit_stat")" -ne "$expected" ]; then
    echo "FAIL unit statistics build $BUILD: $expected units expected in $unit_stat"
    status=1
  else
    echo "units $unit_stat"
  fi
fi
exit "$status"
