#!/usr/bin/env bash
# Gate-level runs of the layout build's synthesized netlist: one top-level test in Verilator and
# the reset from X in Icarus.
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$(pwd)

BUILD_DIR="${BUILD_DIR:-build}"
JOBS="${JOBS:-$(nproc)}"
DESIGN_CONFIG="${DESIGN_CONFIG:-$root/syn/asap7/config.mk}"
GATE_TEST="${GATE_TEST:-march_faults}"
GATE_SEED="${GATE_SEED:-1}"
GATE_TIMEOUT="${GATE_TIMEOUT:-3600}"

work=$(realpath -m "$BUILD_DIR/gates")
netlist="$work/results/asap7/amb_pnr_top/base/1_2_yosys.v"
cells_dir="$FLOW_HOME/platforms/asap7/verilog/stdcell"
cells=("$cells_dir"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_TT_201020.v
  "$cells_dir"/asap7sc7p5t_SEQ_RVT_TT_220101.v)
mkdir -p "$work"

# FILE LISTS
# Paths in a list are relative to the list, -F includes another list, and +define and +incdir
# lines pass.
expand_list() {
  local list=$1
  local dir
  local line
  dir=$(dirname "$list")
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      '' | '#'* | '//'*) ;;
      '-F '*) expand_list "$dir/${line#-F }" || return 1 ;;
      +define+*) echo "$line" ;;
      +incdir+*) echo "+incdir+$(realpath -e "$dir/${line#+incdir+}")" || return 1 ;;
      -* | +*)
        echo "unsupported line in $list: $line" >&2
        return 1
        ;;
      *) realpath -e "$dir/$line" || return 1 ;;
    esac
  done <"$list"
}

# SYNTHESIS
if ! { expand_list rtl/amb.f && expand_list rtl/pnr/pnr.f; } >"$work/amb_files.txt"; then
  echo "FAIL gates: the RTL file lists do not expand"
  exit 1
fi
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$DESIGN_CONFIG" WORK_HOME="$work" \
  AMB_UNIT=top NUM_CORES="$JOBS" synth >"$work/synth.log" 2>&1 || [ ! -f "$netlist" ]; then
  echo "FAIL gates: synthesis (log: $work/synth.log)"
  exit 1
fi
cells_count=$(awk '/ cells$/ {print $1; exit}' "$work/reports/asap7/amb_pnr_top/base/synth_stat.txt")
echo "gates: netlist of amb_pnr_top, $cells_count cells"

for file in "${cells[@]}"; do
  if [ ! -f "$file" ]; then
    echo "FAIL gates: cell model $file missing"
    exit 1
  fi
done

status=0

# CELL FUNCTIONS
# Under Verilator the platform's Verilog cell models update their flops in an order that let a
# macro model read its write address and data after the clock edge, one operation early. The
# Verilator run therefore takes the cells as Yosys reads them from the platform's Liberty (typical
# corner), whose flops update by nonblocking assignment like the RTL. Icarus keeps the Verilog
# models, which carry X through their primitives.
liberty_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
liberty=("$liberty_dir"/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_TT_nldm_211120.lib.gz
  "$liberty_dir"/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
  "$liberty_dir"/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib)
cell_functions="$work/cell_functions.v"
if ! yosys -q -p "read_liberty -ignore_miss_func -ignore_redef ${liberty[*]}; write_verilog -noattr $cell_functions" \
  >"$work/cell_functions.log" 2>&1; then
  echo "FAIL gates: cell functions from the Liberty (log: $work/cell_functions.log)"
  exit 1
fi

# TOP-LEVEL TEST IN VERILATOR
# The testbench takes the netlist in place of the RTL and the package only for its own types.
# The RTL wrapper is left out of the testbench list.
if ! expand_list dv/tb/tb.f | grep -v "^$root/rtl/" >"$work/tb_files.txt"; then
  echo "FAIL gates: dv/tb/tb.f does not expand"
  exit 1
fi
vdir="$work/verilator"
mkdir -p "$vdir"
if timeout "$GATE_TIMEOUT" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-SPECIFYIGN --x-assign unique --x-initial unique --timescale 1ps/1ps --top-module tb_top \
  -GBUILD=5 +incdir+dv/tests +incdir+dv/tb +incdir+dv/model rtl/pkg/amb_ecc_pkg.sv \
  rtl/pkg/amb_pkg.sv "$netlist" \
  "$cell_functions" $(cat "$work/tb_files.txt") -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
  --build-jobs "$JOBS" -Mdir "$vdir/obj" -o tb >"$vdir/build.log" 2>&1; then
  log="$vdir/${GATE_TEST}_s$GATE_SEED.log"
  timeout "$GATE_TIMEOUT" "$vdir/obj/tb" +TEST="$GATE_TEST" +SEED="$GATE_SEED" \
    +verilator+seed+"$GATE_SEED" +verilator+rand+reset+2 >"$log" 2>&1
  if grep -q "^TEST PASSED" "$log"; then
    echo "PASS gates verilator: $(grep -m1 '^TEST PASSED' "$log")"
  else
    echo "FAIL gates verilator: $(grep -m1 -E '^TEST FAILED|%Error|%Fatal' "$log") (log: $log)"
    status=1
  fi
else
  echo "FAIL gates verilator: netlist testbench does not build (log: $vdir/build.log)"
  grep -m5 '%Error' "$vdir/build.log"
  status=1
fi

# RESET FROM X IN ICARUS
# Flops, macros and the fuse responder start at X, and both resets fall at 1 ps. The bench checks
# the control outputs and the macro models count unknown enables from the first clock edge on.
# Icarus cannot elaborate the package, so slang reports the collar count, the port struct widths
# and the checked response bits, and the bench takes them as parameters.
idir="$work/icarus"
mkdir -p "$idir"
layout=
if slang --top port_layout rtl/pkg/amb_pkg.sv dv/gates/port_layout.sv \
  >"$idir/port_layout.log" 2>&1; then
  layout=$(sed -n 's/^.*\$info encountered: PORT-LAYOUT //p' "$idir/port_layout.log")
fi
params=()
for field in $layout; do
  [[ "$field" =~ ^[A-Z_]+=[0-9]+$ ]] && params+=("-Ptb_reset_x.$field")
done
macros=$(expand_list dv/mem/macros.f)
if [ "${#params[@]}" != 6 ] || [ "$(wc -w <<<"$layout")" != 6 ]; then
  echo "FAIL gates icarus: no port layout from the package (log: $idir/port_layout.log)"
  status=1
elif iverilog -g2012 "${params[@]}" -o "$idir/sim" -s tb_reset_x "$netlist" "${cells[@]}" $macros \
  dv/gates/tb_reset_x.sv >"$idir/build.log" 2>&1; then
  log="$idir/reset_x.log"
  timeout "$GATE_TIMEOUT" vvp -n "$idir/sim" +X_CHECK_FROM=0 >"$log" 2>&1
  port_warnings=$(grep -c -E 'expects [0-9]+ bit\(s\), given' "$idir/build.log")
  macro_lines=$(grep -c '^MACRO-ENABLES' "$log")
  macro_bad=$(grep '^MACRO-ENABLES' "$log" | awk '$3 == 0 || $5 != 0' | wc -l)
  expected_macros=$(grep -c -E '^ *fake(ram|regfile)[0-9a-z_]* ' "$netlist")
  if grep -q '^RESET-X PASS' "$log" && [ "$port_warnings" = 0 ] && [ "$macro_lines" -gt 0 ] &&
    [ "$macro_lines" = "$expected_macros" ] && [ "$macro_bad" = 0 ]; then
    echo "PASS gates icarus: $(grep -m1 '^RESET-X' "$log"), $macro_lines macros with known enables"
  else
    echo "FAIL gates icarus: $(grep -m1 '^RESET-X' "$log"), $port_warnings port size warnings," \
      "$macro_lines of $expected_macros macros reported, $macro_bad without samples or with" \
      "unknown enables (log: $log)"
    grep -m5 '^X-OUTPUT' "$log"
    status=1
  fi
else
  echo "FAIL gates icarus: netlist bench does not build (log: $idir/build.log)"
  grep -m5 -i 'error' "$idir/build.log"
  status=1
fi

exit $status
