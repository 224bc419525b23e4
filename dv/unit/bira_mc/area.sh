#!/usr/bin/env bash
# Synthesizes amb_bira for one shape per scheme with the ASAP7 library and writes area.json.
# Arguments: output folder, then the amb_bira source files.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=$1
shift
work="$out/area"
mkdir -p "$work"
lib_dir="${FLOW_HOME:-}/platforms/asap7/lib/NLDM"

# Shapes of the default build: collar 1 (ESP), collar 0 (RM), collar 9 (WORD)
declare -A shapes=(
  [ESP]="make_shape(4096, 72, PORT_SP, 8, 2, 4, 4, 0, BIRA_ESP, 0)"
  [RM]="make_shape(4096, 72, PORT_SP, 8, 2, 4, 4, 0, BIRA_RM, 0)"
  [WORD]="make_shape(640, 32, PORT_SP, 2, 1, 0, 0, 8, BIRA_WORD, 0)"
)
declare -A names=([ESP]="4096x72 R=4 C=4" [RM]="4096x72 R=4 C=4" [WORD]="640x32 8 words")

write_json() {
  python3 - "$work" "$out/area.json" <<'EOF'
import json, os, sys
work, path = sys.argv[1], sys.argv[2]
area = {}
for scheme in ("ESP", "RM", "WORD"):
    name = os.path.join(work, f"{scheme}.result")
    if not os.path.exists(name):
        area[scheme] = {"reason": "synthesis did not finish"}
        continue
    fields = open(name).read().strip().split("|")
    if fields[0] == "ok":
        area[scheme] = {"cells": int(fields[1]), "area": float(fields[2]), "shape": fields[3]}
    else:
        area[scheme] = {"reason": fields[1]}
json.dump(area, open(path, "w"), indent=1)
EOF
}

rm -f "$work"/*.result
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$lib_dir" ]; then
  for scheme in ESP RM WORD; do
    echo "fail|ASAP7 library not found (FLOW_HOME unset or no platforms/asap7)" >"$work/$scheme.result"
  done
  write_json
  exit 1
fi
libs=("$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz)
seq_lib=$(ls "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_2*.lib)
liberty_args="-liberty $seq_lib"
for lib in "${libs[@]}"; do liberty_args+=" -liberty $lib"; done
sources=("$root/rtl/pkg/amb_pkg.sv" "$root/rtl/common/amb_ram_1r1w.sv"
  "$root/rtl/collar/amb_addr_scramble.sv" "$@")

synth_one() {
  local scheme=$1
  local wrapper="$work/amb_bira_area_$scheme.sv"
  cat >"$wrapper" <<EOF
module amb_bira_area
  import amb_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic fail_valid,
  input  logic [MAX_RAW_ADDR_W-1:0] fail_addr,
  input  logic [MAX_IO_W-1:0] fail_bits,
  input  logic analyse,
  output logic busy,
  output logic result_valid,
  output logic repairable,
  output logic overflow,
  output amb_repair_t result
);
  amb_bira #(
    .SHAPE(${shapes[$scheme]})
  ) u_bira (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .fail_valid  (fail_valid),
    .fail_addr   (fail_addr),
    .fail_bits   (fail_bits),
    .analyse     (analyse),
    .busy        (busy),
    .result_valid(result_valid),
    .repairable  (repairable),
    .overflow    (overflow),
    .result      (result)
  );
endmodule
EOF
  cat >"$work/$scheme.ys" <<EOF
read_slang --ignore-assertions ${sources[*]} $wrapper --top amb_bira_area
synth -top amb_bira_area -flatten
dfflibmap $liberty_args
abc -D 2222 $liberty_args
opt_clean
stat $liberty_args
EOF
  if ! timeout 900 yosys -q -l "$work/$scheme.log" -s "$work/$scheme.ys" >/dev/null 2>&1; then
    echo "fail|yosys failed: $(grep -m1 -iE 'error' "$work/$scheme.log" | cut -c1-120)" \
      >"$work/$scheme.result"
    return
  fi
  local cells area
  # The last statistics are the mapped ones
  cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {value = $1} END {print value}' "$work/$scheme.log")
  area=$(awk '/Chip area for (top )?module/ {value = $NF} END {print value}' "$work/$scheme.log")
  if [ -z "$cells" ] || [ -z "$area" ]; then
    echo "fail|no cell count or area in the yosys log" >"$work/$scheme.result"
  else
    echo "ok|$cells|$area|${names[$scheme]}" >"$work/$scheme.result"
  fi
}

# One job at a time, because the bench simulation runs beside it
synth_one ESP
synth_one RM
synth_one WORD
write_json
grep -h . "$work"/*.result
