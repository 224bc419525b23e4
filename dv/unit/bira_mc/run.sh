#!/usr/bin/env bash
# Builds and runs the Monte Carlo redundancy analysis bench, checks every result, then prints the table.
# MAPS sets maps per lane (default 2000), AREA=0 skips synthesis, BIRA_SOURCES replaces the RTL.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
# shellcheck source=dv/lib.sh
. "$root/dv/lib.sh"
out=${BUILD_DIR:-$root/build}/unit_bira_mc
case "$out" in
  /*) ;;
  *) out="$(pwd)/$out" ;;
esac
maps=${MAPS:-2000}
jobs=${JOBS:-2}
[ "$jobs" -gt 2 ] && jobs=2
mkdir -p "$out"
export PYTHONDONTWRITEBYTECODE=1
start=$(date +%s)
status=0

# ALLOCATOR SELF-CHECK AND MAPS
# Both run beside the bench build, which takes most of the time.
(
  cd "$root/dv/ra" && python3 amb_ra_selftest.py >"$out/selftest.log" 2>&1
  echo $? >"$out/selftest.rc"
  python3 "$here/bira_mc.py" gen --out "$out" --maps "$maps" >"$out/gen.log" 2>&1
  echo $? >"$out/gen.rc"
) &
python_job=$!

# BENCH
if [ -z "${BIRA_SOURCES:-}" ]; then
  shopt -s nullglob
  bira_files=("$root"/rtl/collar/amb_bira*.sv)
  shopt -u nullglob
  if [ ! -f "$root/rtl/collar/amb_bira.sv" ]; then
    echo "FAIL bira_mc: rtl/collar/amb_bira.sv missing"
    wait "$python_job"
    exit 1
  fi
else
  read -r -a bira_files <<<"$BIRA_SOURCES"
fi
# The bench is not held to the RTL lint rules, so its warnings stay in the build log. No mutant
# row runs it, so its C++ is one file of each kind. At -O1 it compiled in 44 CPU seconds against
# 47 at -Os, and the simulation took 29 at both.
if ! JOBS=$jobs amb_unit_build "$out" tb_bira_mc -O1 --output-groups 1 \
  -Wno-fatal -Wno-lint -Wno-style -F rtl/pkg/pkg.f -F rtl/common/common.f \
  rtl/collar/amb_addr_scramble.sv "${bira_files[@]}" "$here/tb_bira_mc_lane.sv" "$here/tb_bira_mc.sv"; then
  echo "FAIL bira_mc build: $amb_unit_error"
  wait "$python_job"
  exit 1
fi
wait "$python_job"
if [ "$(cat "$out/selftest.rc")" != 0 ]; then
  echo "FAIL bira_mc allocator selftest: $(grep -m1 FAIL "$out/selftest.log")"
  status=1
fi
if [ "$(cat "$out/gen.rc")" != 0 ]; then
  echo "FAIL bira_mc map generation: $(tail -n 1 "$out/gen.log")"
  exit 1
fi
rm -f "$out"/results_*.txt

# AREA
# Synthesis runs beside the single-threaded simulation.
rm -f "$out/area.json"
area_job=
if [ "${AREA:-1}" != 0 ]; then
  bash "$here/area.sh" "$out" "${bira_files[@]}" >"$out/area.log" 2>&1 &
  area_job=$!
fi

# SIMULATION
# Assertion failures do not stop the run; the check assigns each to its map.
if ! "$out/obj/tb" +dir="$out" +verilator+error+limit+1000000 >"$out/run.log" 2>&1 ||
  ! grep -q "all lanes finished" "$out/run.log"; then
  echo "FAIL bira_mc simulation: $(grep -m1 -E 'ERROR|%Error|%Fatal' "$out/run.log")"
  status=1
fi
if grep -q "Assertion failed" "$out/run.log"; then
  echo "FAIL bira_mc assertions: $(grep -c 'Assertion failed' "$out/run.log") failures, first:" \
    "$(grep -m1 'Assertion failed' "$out/run.log")"
  status=1
fi

# CHECK
python3 "$here/bira_mc.py" check --out "$out" --maps "$maps" || status=1

[ -n "$area_job" ] && wait "$area_job"
python3 "$here/bira_mc.py" table --out "$out" >"$out/table.txt" || status=1
cat "$out/table.txt"
# An area that was asked for and not measured fails, so the table never goes out without it
if [ "${AREA:-1}" != 0 ] && grep -q "not measured" "$out/table.txt"; then
  echo "FAIL bira_mc area: synthesis gave no area (log: $out/area.log)"
  status=1
fi
echo "bira_mc runtime $(($(date +%s) - start)) s, $maps maps per lane"
exit $status
