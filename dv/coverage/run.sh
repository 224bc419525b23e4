#!/usr/bin/env bash
# Builds build 0 with line, branch and covergroup coverage, runs its tests and checks RTL coverage.
set -u -o pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

BUILD_DIR=${BUILD_DIR:-build}
case "$BUILD_DIR" in
  /*) ;;
  *) BUILD_DIR="$root/$BUILD_DIR" ;;
esac
JOBS=${JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}
TARGET=${TARGET:-90}
RTL_F=${RTL_F:-rtl/amb.f}
CXX_OPT=${CXX_OPT:--O1}
EXCLUSIONS=dv/coverage/exclusions.txt
out="$BUILD_DIR/coverage"
mkdir -p "$out/run"
load_start=$(cut -d' ' -f1-3 /proc/loadavg)
start=$SECONDS

if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$BUILD_DIR/ccache}
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
  export CCACHE_NOHASHDIR=1
fi

# TEST LIST
# The lines of build 0 from dv/tests/cases/*.list, as make test runs them
tests=()
for list in dv/tests/cases/*.list; do
  [ -f "$list" ] || continue
  while read -r build name seed rest; do
    case "$build" in
      '' | \#*) continue ;;
    esac
    if [ -z "${name:-}" ] || [ -z "${seed:-}" ]; then
      echo "FAIL $list: malformed line '$build $name $seed $rest'"
      echo "0 passed, 1 failed"
      exit 1
    fi
    [ "$build" = 0 ] || continue
    tests+=("$name $seed")
  done <"$list"
done

# SOURCES
# The testbench file list that dv/run_tests.sh uses, plus the bound cover point modules
sources=(-F "$RTL_F" -F dv/tb/tb.f dv/coverage/amb_cover.sv)
defines=()

# BUILD
rm -f "$out"/run/*.dat "$out"/run/*.result "$out/merged.dat" "$out/obj/tb"
echo "building build 0 with coverage (log $out/build.log)"
build_start=$SECONDS
timeout "$BUILD_TIMEOUT" verilator --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique --timescale 1ps/1ps \
  --top-module tb_top -GBUILD=0 +incdir+dv/tests +incdir+dv/tb +incdir+dv/model \
  "${defines[@]}" "${sources[@]}" \
  --coverage-line --coverage-user \
  -MAKEFLAGS OPT_FAST="$CXX_OPT" -MAKEFLAGS OPT_SLOW=-O0 --build-jobs "$JOBS" -Mdir "$out/obj" -o tb \
  >"$out/build.log" 2>&1
build_rc=$?
build_seconds=$((SECONDS - build_start))
if [ $build_rc -ne 0 ] || [ ! -x "$out/obj/tb" ]; then
  if [ $build_rc -eq 124 ]; then
    echo "FAIL coverage build timed out after ${BUILD_TIMEOUT}s"
  else
    echo "FAIL coverage build: $(grep -m1 -E '%Error|error:' "$out/build.log")"
  fi
  echo "0 passed, 1 failed"
  exit 1
fi

# RUNS
# Each run writes its own data file. A run that fails its test still gives data; a run that
# leaves no data file fails the coverage check.
run_openocd() {
  local tag=$1 name=$2
  shift 2
  local port_file="$tag.port"
  local script="dv/tests/cases/${name}.tcl"
  rm -f "$port_file"
  if ! command -v openocd >/dev/null 2>&1 || [ ! -f "$script" ]; then
    echo "openocd or $script missing"
    return
  fi
  timeout "$TEST_TIMEOUT" "$out/obj/tb" "$@" +BITBANG +BITBANG_PORT_FILE="$port_file" \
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
  timeout "$TEST_TIMEOUT" openocd -c "set AMB_PORT $(cat "$port_file")" \
    -f dv/tests/cases/openocd.cfg -f "$script" >"$tag.openocd.log" 2>&1
  local orc=$?
  wait $sim
  local src=$?
  if [ $orc -ne 0 ] || ! grep -q "^AMB PASS" "$tag.openocd.log"; then
    echo "openocd exit $orc"
  elif [ $src -ne 0 ] || ! grep -q "^TEST PASSED" "$tag.log"; then
    echo "simulation exit $src"
  fi
}

run_one() {
  local name=$1 seed=$2
  local tag="$out/run/${name}_s${seed}"
  local plus=(+TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2
    +verilator+coverage+file+"$tag.dat")
  local reason=""
  case "$name" in
    openocd_*) reason=$(run_openocd "$tag" "$name" "${plus[@]}") ;;
    *)
      timeout "$TEST_TIMEOUT" "$out/obj/tb" "${plus[@]}" >"$tag.log" 2>&1
      local rc=$?
      if [ $rc -eq 124 ]; then
        reason="wall-clock timeout after ${TEST_TIMEOUT}s"
      elif ! grep -q "^TEST PASSED" "$tag.log" || [ $rc -ne 0 ]; then
        reason=$(grep -m1 -E '^TEST FAILED|%Error|%Fatal' "$tag.log")
        [ -z "$reason" ] && reason="exit code $rc without a result line"
      fi
      ;;
  esac
  if [ -z "$reason" ]; then echo "PASS" >"$tag.result"; else echo "FAIL $reason" >"$tag.result"; fi
}

run_start=$SECONDS
for t in "${tests[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n 2>/dev/null || true; done
  # shellcheck disable=SC2086
  run_one $t &
done
wait
run_seconds=$((SECONDS - run_start))

# TEST RESULTS
# Reported here, counted by make test
test_failed=0
missing=()
for t in "${tests[@]}"; do
  read -r name seed <<<"$t"
  tag="$out/run/${name}_s${seed}"
  result=$(cat "$tag.result" 2>/dev/null || echo "FAIL no result")
  if [ "$result" != PASS ]; then
    echo "test FAIL 0 $name $seed: ${result#FAIL }"
    test_failed=$((test_failed + 1))
  fi
  [ -s "$tag.dat" ] || missing+=("${name}_s${seed}")
done
echo "tests: ${#tests[@]} run, $((${#tests[@]} - test_failed)) passed, $test_failed failed (counted by make test, not here)"

# MERGE AND REPORT
datafiles=()
for t in "${tests[@]}"; do
  read -r name seed <<<"$t"
  [ -s "$out/run/${name}_s${seed}.dat" ] && datafiles+=("$out/run/${name}_s${seed}.dat")
done
merge_ok=1
if [ ${#datafiles[@]} -gt 0 ]; then
  verilator_coverage --write "$out/merged.dat" "${datafiles[@]}" >"$out/merge.log" 2>&1 || merge_ok=0
  verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >"$out/summary.log" 2>&1 || merge_ok=0
else
  merge_ok=0
fi

check_rc=1
if [ $merge_ok = 1 ]; then
  python3 dv/coverage/report.py --data "$out/merged.dat" --summary "$out/summary.log" \
    --exclusions "$EXCLUSIONS" --target "$TARGET" --missing "${#missing[@]}" \
    --details "$out/points.txt"
  check_rc=$?
else
  echo "FAIL no merged coverage data (see $out/merge.log)"
fi
for m in "${missing[@]}"; do echo "FAIL run $m left no coverage data file"; done

# RUNTIME
times >"$out/times.txt"
cpu=$(sed -n 2p "$out/times.txt" | awk '{
  total = 0
  for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
  printf "%d", total }')
echo "runtime: wall $((SECONDS - start)) s (build $build_seconds s, runs $run_seconds s)," \
  "cpu $cpu s, JOBS $JOBS, load average $load_start at start, $(cut -d' ' -f1-3 /proc/loadavg) at end"

if [ $check_rc -eq 0 ]; then
  echo "1 passed, 0 failed"
  exit 0
fi
echo "0 passed, 1 failed"
exit 1
