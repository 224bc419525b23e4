#!/usr/bin/env bash
# Builds one testbench binary per build and runs every line of dv/tests/cases/*.list.
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$(pwd)

BUILD_DIR=${BUILD_DIR:-build}
case "$BUILD_DIR" in
  /*) ;;
  *) BUILD_DIR="$root/$BUILD_DIR" ;;
esac
JOBS=${JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-1800}

# Optional: TESTS (a regular expression on test names) and TEST_BUILDS (build numbers) run a
# subset, RTL_F names another RTL file list and CXX_OPT another C++ optimisation level.
RTL_F=${RTL_F:-rtl/amb.f}
CXX_OPT=${CXX_OPT:--O2}
out="$BUILD_DIR/tests"
mkdir -p "$out"

# TEST LIST
# Lines are "BUILD TESTNAME SEED"; blank lines and # comments are skipped.
tests=()
for list in dv/tests/cases/*.list; do
  [ -f "$list" ] || continue
  while read -r build name seed rest; do
    case "$build" in
      '' | \#*) continue ;;
    esac
    if [ -z "${name:-}" ] || [ -z "${seed:-}" ]; then
      echo "FAIL $list: malformed line '$build $name $seed $rest'"
      exit 1
    fi
    if [ -n "${TESTS:-}" ] && ! [[ "$name" =~ $TESTS ]]; then continue; fi
    if [ -n "${TEST_BUILDS:-}" ] && ! [[ " $TEST_BUILDS " == *" $build "* ]]; then continue; fi
    tests+=("$build $name $seed")
  done <"$list"
done
if [ ${#tests[@]} -eq 0 ]; then
  echo "FAIL no tests found in dv/tests/cases/*.list"
  echo "0 passed, 1 failed"
  exit 1
fi
# Largest builds first (64 collars, then 16), so the longest compiles do not start last
builds=$(printf '%s\n' "${tests[@]}" | awk '{print $1}' | sort -un |
  awk '{print ($1 == 4 ? 0 : $1 == 0 ? 1 : 2), $1}' | sort -n -k1,1 -k2,2 | awk '{print $2}')

# SOURCES
sources=(-F "$RTL_F")
if [ -f dv/model/model.f ]; then
  sources+=(-F dv/model/model.f)
else
  sources+=(dv/model/amb_model_pkg.sv)
fi
sources+=(dv/mem/amb_sram_model.sv dv/mem/amb_fuse_model.sv)
defines=()
[ -f dv/tests/march_tests.svh ] && defines+=(+define+AMB_MARCH_TESTS)
sources+=(dv/tb/amb_tb_if.sv dv/tb/amb_tb_pkg.sv dv/tb/amb_tests_pkg.sv dv/tb/tb_top.sv
  dv/tb/amb_bitbang.c)

# BUILDS
# The testbench classes are not held to the RTL lint rules, so warnings go to the build log
# and do not stop the build (-Wno-fatal). Builds run one at a time, largest first, each
# compiling its files in parallel.
build_one() {
  local b=$1
  local dir="$out/b$b"
  mkdir -p "$dir"
  rm -f "$dir/obj/tb"
  # The 64-collar build is about 60 MB of C++ and runs only short tests, so it compiles unoptimised.
  local opt=$CXX_OPT
  [ "$b" = 4 ] && opt=${CXX_OPT_WIDE:--O0}
  timeout "$BUILD_TIMEOUT" verilator --binary --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique --timescale 1ps/1ps \
    --top-module tb_top -GBUILD="$b" +incdir+dv/tests +incdir+dv/tb +incdir+dv/model \
    "${defines[@]}" "${sources[@]}" \
    -CFLAGS "$opt" --build-jobs "$JOBS" -Mdir "$dir/obj" -o tb \
    >"$dir/build.log" 2>&1
  echo $? >"$dir/build.rc"
}

# UNIT TESTBENCHES
# Each dv/unit/<name>/run.sh builds and runs its own bench and exits non-zero on a failure. They
# run beside the top-level builds, two at a time. UNITS selects them (default all, "none" skips).
unit_names=()
for script in dv/unit/*/run.sh; do
  name=$(basename "$(dirname "$script")")
  if [ "${UNITS:-all}" = all ] || [[ " ${UNITS:-} " == *" $name "* ]]; then unit_names+=("$name"); fi
done
mkdir -p "$out/unit"
run_units() {
  local name
  for name in "${unit_names[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge 2 ]; do wait -n; done
    (
      BUILD_DIR="$out/unit" JOBS=2 timeout "$BUILD_TIMEOUT" bash "dv/unit/$name/run.sh" \
        >"$out/unit/$name.log" 2>&1
      echo $? >"$out/unit/$name.rc"
    ) &
  done
  wait
}
run_units &

for b in $builds; do
  build_one "$b"
done

# RUNS
run_one() {
  local b=$1 name=$2 seed=$3
  local dir="$out/b$b"
  local tag="$out/run/${name}_b${b}_s${seed}"
  local bin="$dir/obj/tb"
  local plus=(+TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2)
  local reason=""
  mkdir -p "$out/run"
  local build_rc
  build_rc=$(cat "$dir/build.rc" 2>/dev/null)
  if [ "$build_rc" = 124 ]; then
    reason="build $b timed out after ${BUILD_TIMEOUT}s"
  elif [ "$build_rc" != 0 ] || [ ! -x "$bin" ]; then
    reason="build $b failed: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
  else
    case "$name" in
      openocd_*) reason=$(run_openocd "$bin" "$name" "$tag" "${plus[@]}") ;;
      *)
        timeout "$TEST_TIMEOUT" "$bin" "${plus[@]}" >"$tag.log" 2>&1
        local rc=$?
        if [ $rc -eq 124 ]; then
          reason="wall-clock timeout after ${TEST_TIMEOUT}s"
        elif ! grep -q "^TEST PASSED" "$tag.log" || [ $rc -ne 0 ]; then
          reason=$(grep -m1 -E '^TEST FAILED|%Error|%Fatal' "$tag.log")
          [ -z "$reason" ] && reason="exit code $rc without a result line"
        fi
        ;;
    esac
  fi
  if [ -z "$reason" ]; then echo "PASS" >"$tag.result"; else echo "FAIL $reason" >"$tag.result"; fi
}

# The simulation serves remote_bitbang on a free port that it writes to a file; OpenOCD then
# runs the Tcl script, which prints AMB PASS when every check held.
run_openocd() {
  local bin=$1 name=$2 tag=$3
  shift 3
  local port_file="$tag.port"
  local script="dv/tests/cases/${name}.tcl"
  rm -f "$port_file"
  if ! command -v openocd >/dev/null 2>&1; then
    echo "openocd not found"
    return
  fi
  if [ ! -f "$script" ]; then
    echo "no script $script"
    return
  fi
  timeout "$TEST_TIMEOUT" "$bin" "$@" +BITBANG +BITBANG_PORT_FILE="$port_file" \
    >"$tag.log" 2>&1 &
  local sim=$!
  local waited=0
  while [ ! -s "$port_file" ] && [ $waited -lt 600 ] && kill -0 $sim 2>/dev/null; do
    sleep 0.1
    waited=$((waited + 1))
  done
  if [ ! -s "$port_file" ]; then
    kill $sim 2>/dev/null
    wait $sim 2>/dev/null
    echo "simulation did not open its remote_bitbang port"
    return
  fi
  local port
  port=$(cat "$port_file")
  timeout "$TEST_TIMEOUT" openocd -c "set AMB_PORT $port" -f dv/tests/cases/openocd.cfg \
    -f "$script" >"$tag.openocd.log" 2>&1
  local orc=$?
  wait $sim
  local src=$?
  if [ $orc -ne 0 ] || ! grep -q "^AMB PASS" "$tag.openocd.log"; then
    local why
    why=$(grep -m1 -E '^AMB FAIL|Error' "$tag.openocd.log")
    echo "openocd exit $orc: ${why:-no AMB PASS line}"
  elif [ $src -ne 0 ] || ! grep -q "^TEST PASSED" "$tag.log"; then
    local why
    why=$(grep -m1 -E '^TEST FAILED|%Error|%Fatal' "$tag.log")
    echo "simulation exit $src: ${why:-no result line}"
  fi
}

for t in "${tests[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_one $t &
done
# The plain wait also collects the unit testbenches started above.
wait

# REPORT
passed=0
failed=0
for name in "${unit_names[@]}"; do
  rc=$(cat "$out/unit/$name.rc" 2>/dev/null || echo missing)
  known=""
  [ -f dv/known_issues.txt ] && known=$(awk -v n="unit:$name" '$1 == n {print; exit}' dv/known_issues.txt)
  if [ "$rc" = 0 ]; then
    echo "PASS unit $name"
    passed=$((passed + 1))
  elif [ -n "$known" ]; then
    echo "KNOWN unit $name: see $out/unit/$name.log"
  else
    echo "FAIL unit $name (exit $rc)"
    grep -m3 -E 'FAIL|ERROR|%Error' "$out/unit/$name.log" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
done
for t in "${tests[@]}"; do
  read -r b name seed <<<"$t"
  result=$(cat "$out/run/${name}_b${b}_s${seed}.result" 2>/dev/null || echo "FAIL no result")
  known=""
  if [ -f dv/known_issues.txt ]; then
    known=$(awk -v n="$name" -v b="$b" '$1 == n && $2 == b {print; exit}' dv/known_issues.txt)
  fi
  if [ "$result" = PASS ]; then
    if [ -n "$known" ]; then
      echo "FIXED $b $name $seed (listed in dv/known_issues.txt)"
    else
      echo "PASS $b $name $seed"
    fi
    passed=$((passed + 1))
  elif [ -n "$known" ]; then
    echo "KNOWN $b $name $seed: ${result#FAIL }"
  else
    echo "FAIL $b $name $seed"
    echo "  ${result#FAIL }"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
