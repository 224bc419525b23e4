#!/usr/bin/env bash
# Lays out the layout build unit by unit through the flow's final report, then checks each unit.
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$(pwd)

BUILD_DIR="${BUILD_DIR:-build}"
JOBS="${JOBS:-$(nproc)}"
DESIGN_CONFIG="${DESIGN_CONFIG:-$root/syn/asap7/config.mk}"
PNR_UNITS="${PNR_UNITS:-collar0 collar1 collar2 collar3 hub}"
CHECK_ONLY="${CHECK_ONLY:-0}"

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

# CHECK
# Reads the flow's reports of one unit and fails on a missing report or section.
check_unit() {
  local unit=$1 work=$2 nick=$3
  local reports="$work/reports/asap7/$nick/base"
  local logs="$work/logs/asap7/$nick/base"
  local signoff="$reports/amb_signoff.rpt"
  local status=0
  local file
  for file in "$reports/synth_stat.txt" "$logs/5_2_route.log" "$reports/5_route_drc.rpt" \
    "$reports/6_finish.rpt" "$signoff"; do
    if [ ! -f "$file" ]; then
      echo "FAIL pnr $unit: report $file missing"
      return 1
    fi
  done

  local cells
  cells=$(awk '/ cells$/ {print $1; exit}' "$reports/synth_stat.txt")
  local area
  area=$(awk '/Chip area/ {print $NF; exit}' "$reports/synth_stat.txt")
  local drc
  drc=$(grep -c 'violation type' "$reports/5_route_drc.rpt")
  local route_drc
  route_drc=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" | tail -n 1 |
    awk '{print $NF}')
  if [ -z "$cells" ] || [ -z "$area" ] || [ -z "$route_drc" ]; then
    echo "FAIL pnr $unit: cell count, area or router violation count missing"
    return 1
  fi
  echo "pnr $unit: $cells cells and $area um^2 after synthesis, router DRC $route_drc, DRC report" \
    "$drc entries"
  if [ "$route_drc" != 0 ] || [ "$drc" != 0 ]; then
    echo "FAIL pnr $unit: router DRC violations"
    status=1
  fi

  local section
  for section in routing 'setup WC' 'hold WC' 'setup BC' 'hold BC' ports end; do
    if ! grep -q "^SECTION $section" "$signoff"; then
      echo "FAIL pnr $unit: section '$section' missing from $signoff"
      status=1
    fi
  done
  local line
  while read -r line; do
    echo "pnr $unit: ${line#SECTION }"
    set -- $line
    case "$2" in
      routing)
        if [ "$4" = 0 ] || [ "$6" != 0 ]; then
          echo "FAIL pnr $unit: $6 of $4 nets unrouted"
          status=1
        fi
        ;;
      setup | hold)
        if [ "$5" = none ] || [ "${5#-}" != "$5" ] || [ "$9" != 0 ]; then
          echo "FAIL pnr $unit: $2 slack at $3 is $5 ps, $9 failing endpoints"
          status=1
        fi
        ;;
      ports)
        if [ "$3" = 0 ] || [ "$5" != 0 ]; then
          echo "FAIL pnr $unit: $5 ports without a minimum and a maximum delay"
          status=1
        fi
        ;;
    esac
  done < <(grep '^SECTION' "$signoff" | grep -v '^SECTION end')
  return $status
}

# UNITS
status=0
for unit in $PNR_UNITS; do
  work=$(realpath -m "$BUILD_DIR/pnr/$unit")
  case "$unit" in
    top | hub) nick=amb_pnr_$unit ;;
    collar*) nick=amb_pnr_$unit ;;
    *)
      echo "FAIL pnr: unknown unit $unit"
      status=1
      continue
      ;;
  esac
  mkdir -p "$work"
  if [ "$CHECK_ONLY" != 1 ]; then
    if ! { expand_list rtl/amb.f && expand_list rtl/pnr/pnr.f; } >"$work/amb_files.txt"; then
      echo "FAIL pnr $unit: rtl/amb.f or rtl/pnr/pnr.f does not expand"
      status=1
      continue
    fi
    start=$SECONDS
    if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$DESIGN_CONFIG" WORK_HOME="$work" \
      AMB_UNIT="$unit" NUM_CORES="$JOBS" "$work/logs/asap7/$nick/base/6_report.log" \
      >"$work/flow.log" 2>&1; then
      echo "FAIL pnr $unit: flow stopped after $((SECONDS - start)) s (log: $work/flow.log)"
      grep -E 'ERROR|[Ee]rror:' "$work/flow.log" | head -n 10
      status=1
      continue
    fi
    echo "pnr $unit: flow done in $((SECONDS - start)) s"
  fi
  check_unit "$unit" "$work" "$nick" || status=1
done
exit $status
