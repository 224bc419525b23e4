#!/usr/bin/env bash
# Builds one testbench binary per build and runs the lines of dv/tests/cases/*.list and the unit benches of one suite.
set -u -o pipefail
cd "$(dirname "$0")/.."
# shellcheck source=dv/lib.sh
. dv/lib.sh
amb_build_dir
amb_ccache

JOBS=${JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
# A testbench compile shares two cores with the lint lane in CI, and build 0 with coverage then
# took more than 30 minutes of wall time.
BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}
UNIT_TIMEOUT=${UNIT_TIMEOUT:-1800}

# Optional: TESTS (a regular expression on test names) and TEST_BUILDS (build numbers) run a
# subset, UNITS names the unit benches to run ("all" by default, "none" for none), RTL_F names
# another RTL file list, and CXX_OPT, CXX_OPT_SHORT and CXX_OPT_WIDE set the C++ optimisation of
# the per-cycle code of builds 0 to 3, of the builds in SHORT_BUILDS and of the 64-collar build.
# Build 5 runs one short test, so its compile is what counts. At -O0 the tests of builds 1 and 3
# took longer than their compile saved, and build 6 runs the ECC tests besides three online and
# March lines, which alone took 118 CPU seconds at -O0 against 12 at -O1 (its compile 166 and
# 311).
RTL_F=${RTL_F:-rtl/amb.f}
CXX_OPT=${CXX_OPT:--O1}
CXX_OPT_SHORT=${CXX_OPT_SHORT:--O0}
CXX_OPT_WIDE=${CXX_OPT_WIDE:--O0}
SHORT_BUILDS=${SHORT_BUILDS-5}

# SUITE picks the lines and unit bench runs: ci (make test, the default), regress (make regress,
# the runs that repeat a case of ci on another build or seed) or all. A regress run works in its
# own folder, so that it leaves the results and coverage data of make test as they were.
SUITE=${SUITE:-ci}
export SUITE
out="$BUILD_DIR/tests"
[ "$SUITE" = regress ] && out="$BUILD_DIR/regress"

# COVERAGE_BUILDS are compiled with line, branch and cover point coverage and the bound cover
# modules, and each of their runs writes its own data file, which make coverage merges. Build 0
# carries the coverage target. Coverage is taken of the RTL only (dv/coverage/rtl_only.vlt).
if [ "$SUITE" = regress ]; then
  COVERAGE_BUILDS=${COVERAGE_BUILDS-}
else
  COVERAGE_BUILDS=${COVERAGE_BUILDS-0}
fi
mkdir -p "$out/run" "$out/unit"

amb_read_tests || {
  echo "0 passed, 1 failed"
  exit 1
}
tests=("${amb_tests[@]}")
amb_read_units
unit_missing=("${amb_units_missing[@]}")

# UNIT BENCH SUITES
# An entry sets one variable of dv/unit/NAME/run.sh for that suite. A bench without a ci entry
# runs whole in make test, and only benches with a regress entry run in make regress. Run alone,
# the scripts take every build and configuration, and so does the mutant runner.
declare -A unit_ci=(
  [access]="BUILDS=0"
  [repair]="REPAIR_BUILDS=0"
  [sched]="SCHED_BUILDS=0 99"
)
declare -A unit_regress=(
  [access]="BUILDS=1 4"
  [repair]="REPAIR_BUILDS=3 4"
  [sched]="SCHED_BUILDS=98"
)
unit_names=()
for name in "${amb_units[@]}"; do
  [ "$SUITE" = regress ] && [ -z "${unit_regress[$name]:-}" ] && continue
  unit_names+=("$name")
done

if [ ${#tests[@]} -eq 0 ] && [ ${#unit_names[@]} -eq 0 ]; then
  echo "FAIL no tests found in dv/tests/cases/*.list"
  echo "0 passed, 1 failed"
  exit 1
fi

builds=$(printf '%s\n' "${tests[@]}" | awk 'NF {print $1}' | sort -un)

# SOURCES
sources=(-F "$RTL_F" -F dv/tb/tb.f)
coverage_sources=(dv/coverage/amb_cover.sv dv/coverage/rtl_only.vlt --coverage-line --coverage-user)

is_coverage_build() {
  [[ " $COVERAGE_BUILDS " == *" $1 "* ]]
}

# TASKS
# Builds, unit benches and test runs share JOBS slots. The long tasks (builds and unit benches)
# start first, and a test starts as soon as its build is done and a slot is free. Each task
# appends its wall and CPU seconds to times.txt.
# The testbench classes are not held to the RTL lint rules, so warnings go to the build log and
# do not stop the build (-Wno-fatal). Code that runs once at start-up is compiled unoptimised.
# Each build and unit bench compiles with one make job, since the pool already runs JOBS tasks side
# by side. With one job Verilator writes the per-cycle code into one C++ file and the start-up code
# into another: build 1 then took 91 CPU seconds to compile, against 112 with two files of each
# (--build-jobs 2) and 404 with a file per module and class.
build_one() {
  local b=$1
  local dir="$out/b$b"
  local opt=$CXX_OPT
  [[ " $SHORT_BUILDS " == *" $b "* ]] && opt=$CXX_OPT_SHORT
  [ "$b" = 4 ] && opt=$CXX_OPT_WIDE
  local extra=()
  is_coverage_build "$b" && extra=("${coverage_sources[@]}")
  mkdir -p "$dir"
  rm -f "$dir/obj/tb" "$dir/coverage"
  local start=$SECONDS
  timeout "$BUILD_TIMEOUT" verilator --binary --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique --timescale 1ps/1ps \
    --top-module tb_top -GBUILD="$b" +incdir+dv/tests +incdir+dv/tb +incdir+dv/model \
    "${sources[@]}" "${extra[@]}" \
    -MAKEFLAGS OPT_FAST="$opt" -MAKEFLAGS OPT_SLOW=-O0 --build-jobs 1 -Mdir "$dir/obj" -o tb \
    >"$dir/build.log" 2>&1
  local rc=$?
  [ $rc = 0 ] && is_coverage_build "$b" && touch "$dir/coverage"
  amb_cpu "$dir/build.times"
  echo "build $b $((SECONDS - start)) $amb_cpu_seconds" >>"$out/times.txt"
  echo $rc >"$dir/build.rc.tmp" && mv "$dir/build.rc.tmp" "$dir/build.rc"
}

run_unit() {
  local name=$1
  local start=$SECONDS
  local setting=""
  case "$SUITE" in
    ci) setting=${unit_ci[$name]:-} ;;
    regress) setting=${unit_regress[$name]:-} ;;
    *)
      setting=${unit_ci[$name]:-}
      [ -n "$setting" ] && unset "${setting%%=*}"
      setting=""
      ;;
  esac
  [ -n "$setting" ] && export "${setting%%=*}=${setting#*=}"
  BUILD_DIR="$out/unit" JOBS=1 timeout "$UNIT_TIMEOUT" bash "dv/unit/$name/run.sh" \
    >"$out/unit/$name.log" 2>&1
  local rc=$?
  amb_cpu "$out/unit/$name.times"
  echo $((SECONDS - start)) >"$out/unit/$name.seconds"
  echo "unit $name $((SECONDS - start)) $amb_cpu_seconds" >>"$out/times.txt"
  echo $rc >"$out/unit/$name.rc"
}

run_one() {
  local b=$1 name=$2 seed=$3
  local dir="$out/b$b"
  local tag="$out/run/${name}_b${b}_s${seed}"
  local bin="$dir/obj/tb"
  local plus=(+TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2)
  local reason=""
  local start=$SECONDS
  local build_rc
  rm -f "$tag.dat"
  [ -f "$dir/coverage" ] && plus+=(+verilator+coverage+file+"$tag.dat")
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
  amb_cpu "$tag.times"
  echo "test $b $name $seed $((SECONDS - start)) $amb_cpu_seconds" >>"$out/times.txt"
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

# ORDER
# Every queue runs longest first, so that the pool ends on short tasks rather than on one long
# one. The CPU seconds of the last run in this build folder give the order where it has them.
# Otherwise the estimates below do, which come from a make test at JOBS=2: a build by its compile,
# a unit bench by its whole run, a test by the mean of its build, and LONG_TESTS ahead of all.
LONG_TESTS=${LONG_TESTS-count_march march_faults_tap tap_reset_kept tap_reset_outstanding fifo_drain_mixed}
declare -A last_cpu=()
if [ -f "$out/times.txt" ]; then
  while read -r kind f1 f2 f3 f4 f5; do
    case "$kind" in
      build | unit) last_cpu["$kind $f1"]=$f3 ;;
      test) last_cpu["test $f1 $f2 $f3"]=$f5 ;;
    esac
  done <"$out/times.txt"
fi
declare -A estimate=(
  ["build 0"]=370 ["build 4"]=290 ["build 3"]=155 ["build 6"]=150 ["build 2"]=115 ["build 1"]=100
  ["build 5"]=75
  ["unit collar"]=160 ["unit online"]=145 ["unit ecc_report"]=130 ["unit bira_mc"]=130
  ["unit bira"]=130 ["unit access"]=120 ["unit repair"]=100 ["unit fifo"]=90 ["unit sched"]=85
  ["unit engine"]=80 ["unit ram"]=60 ["unit ecc"]=50 ["unit model"]=45
  ["test 4"]=40 ["test 2"]=10 ["test 0"]=15 ["test 6"]=2 ["test 3"]=1 ["test 1"]=1 ["test 5"]=1
)
cost() {
  local key=$1 kind b name
  if [ -n "${last_cpu[$key]:-}" ]; then
    echo "${last_cpu[$key]}"
    return
  fi
  read -r kind b name _ <<<"$key"
  if [ "$kind" = test ] && [[ " $LONG_TESTS " == *" $name "* ]]; then
    echo 100000
  elif [ "$kind" = test ]; then
    echo "${estimate[test $b]:-10}"
  else
    echo "${estimate[$key]:-100}"
  fi
}
longest_first() {
  local item
  for item in "$@"; do printf '%s\t%s\n' "$(cost "$item")" "$item"; done |
    sort -s -t "$(printf '\t')" -k1,1nr | cut -f2
}

# SCHEDULE
rm -f "$out/times.txt" "$out"/unit/*.rc
for t in "${tests[@]}"; do
  read -r b name seed <<<"$t"
  rm -f "$out/run/${name}_b${b}_s${seed}".{result,dat}
done
for b in $builds; do rm -f "$out/b$b/build.rc"; done
# Builds go ahead of the unit benches, because every test waits for its build.
long=()
queue=()
for b in $builds; do queue+=("build $b"); done
mapfile -t long < <(longest_first "${queue[@]}")
queue=()
for name in "${unit_names[@]}"; do queue+=("unit $name"); done
mapfile -t -O "${#long[@]}" long < <(longest_first "${queue[@]}")
queue=()
for t in "${tests[@]}"; do queue+=("test $t"); done
mapfile -t waiting < <(longest_first "${queue[@]}" | sed 's/^test //')

while :; do
  while [ "$(jobs -rp | wc -l)" -lt "$JOBS" ]; do
    if [ ${#long[@]} -gt 0 ]; then
      read -r kind what <<<"${long[0]}"
      long=("${long[@]:1}")
      if [ "$kind" = build ]; then build_one "$what" & else run_unit "$what" & fi
      continue
    fi
    # The first waiting test whose build has finished
    picked=-1
    for i in "${!waiting[@]}"; do
      read -r b _ <<<"${waiting[$i]}"
      if [ -f "$out/b$b/build.rc" ]; then
        picked=$i
        break
      fi
    done
    [ $picked -lt 0 ] && break
    # shellcheck disable=SC2086
    run_one ${waiting[$picked]} &
    unset "waiting[$picked]"
    waiting=("${waiting[@]}")
  done
  if [ ${#long[@]} -eq 0 ] && [ ${#waiting[@]} -eq 0 ]; then break; fi
  # Wait for a task to end; a short sleep covers a build that ended before the wait began.
  if [ "$(jobs -rp | wc -l)" -gt 0 ]; then wait -n 2>/dev/null || true; else sleep 1; fi
done
wait

# REPORT
passed=0
failed=0
for name in "${unit_missing[@]}"; do
  echo "NOTE unit $name: dv/unit/$name has no run.sh, so nothing was run"
done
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
    if [ "$rc" = 124 ]; then
      echo "FAIL unit $name (wall-clock timeout after ${UNIT_TIMEOUT}s)"
    else
      echo "FAIL unit $name (exit $rc)"
    fi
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
