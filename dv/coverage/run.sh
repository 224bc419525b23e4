#!/usr/bin/env bash
# Merges the coverage data of the default build's tests and checks it against the target.
set -u -o pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=dv/lib.sh
. dv/lib.sh
amb_build_dir

JOBS=${JOBS:-2}
TARGET=${TARGET:-90}
EXCLUSIONS=dv/coverage/exclusions.txt
tests_out="$BUILD_DIR/tests"
out="$BUILD_DIR/coverage"
mkdir -p "$out"
start=$SECONDS

# RUNS
# make test compiles build 0 with coverage and leaves one data file per run. Alone, or with
# RUNS=1, this script has dv/run_tests.sh build and run build 0 first; REUSE=1 takes the data of
# the last make test in BUILD_DIR. Test failures are reported here but counted by make test.
if [ "${REUSE:-0}" != 1 ]; then
  echo "running the build 0 tests with coverage (log $out/tests.log)"
  TESTS='' TEST_BUILDS=0 UNITS=none COVERAGE_BUILDS=0 JOBS=$JOBS BUILD_DIR="$BUILD_DIR" \
    dv/run_tests.sh >"$out/tests.log" 2>&1
  grep -E '^(FAIL|KNOWN|FIXED) |^  ' "$out/tests.log" | sed 's/^/test /'
  echo "tests: $(tail -n 1 "$out/tests.log") (counted by make test, not here)"
fi

# DATA FILES
# One per build 0 line of the test lists, written by a coverage build and newer than its binary
TEST_BUILDS=0 TESTS='' amb_read_tests || {
  echo "0 passed, 1 failed"
  exit 1
}
binary="$tests_out/b0/obj/tb"
datafiles=()
missing=()
if [ ! -f "$tests_out/b0/coverage" ] || [ ! -x "$binary" ]; then
  echo "FAIL build 0 in $tests_out has no coverage instrumentation (COVERAGE_BUILDS left out 0)"
fi
for t in "${amb_tests[@]}"; do
  read -r b name seed <<<"$t"
  data="$tests_out/run/${name}_b${b}_s${seed}.dat"
  if [ -s "$data" ] && [ -f "$tests_out/b0/coverage" ] && [ "$data" -nt "$binary" ]; then
    datafiles+=("$data")
  else
    missing+=("${name}_s${seed}")
  fi
done
for m in "${missing[@]}"; do echo "FAIL run $m left no coverage data file"; done

# MERGE AND REPORT
merge_ok=1
rm -rf "$out/merged.dat" "$out/annotated"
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
amb_cpu "$out/times.txt"
echo "runtime: wall $((SECONDS - start)) s, cpu $amb_cpu_seconds s, ${#datafiles[@]} data files"

if [ $check_rc -eq 0 ] && [ ${#missing[@]} -eq 0 ]; then
  echo "1 passed, 0 failed"
  exit 0
fi
echo "0 passed, 1 failed"
exit 1
