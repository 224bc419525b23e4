#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run the test that should catch it.
set -u -o pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
# shellcheck source=dv/lib.sh
. dv/lib.sh
amb_build_dir
amb_ccache
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
benches_list=$root/dv/mutants/benches.txt
out=$BUILD_DIR/mutants
jobs=${JOBS:-2}
# A mutant run normally takes under a minute; the limit sits far above that, so only a hang
# reaches it, and a hang is no kill.
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-1800}
MUTANT_OPT=${MUTANT_OPT:--O0}
mkdir -p "$out/bin"

# MUTANT BUILDS
# Every Verilator call of a mutant's bench goes through this wrapper. It compiles the C++ at
# MUTANT_OPT, because each mutant bench is built once and mostly stops early, and it defines
# AMB_FAIL_FAST, on which the benches stop with $fatal at their first error. Only this runner
# defines it.
verilator_bin=$(command -v verilator) || {
  echo "FAIL verilator not found"
  echo "0 passed, 1 failed"
  exit 1
}
printf '#!/usr/bin/env bash\nexec %q "$@" +define+AMB_FAIL_FAST -MAKEFLAGS OPT_FAST=%s -MAKEFLAGS OPT_SLOW=%s\n' \
  "$verilator_bin" "$MUTANT_OPT" "$MUTANT_OPT" >"$out/bin/verilator"
chmod +x "$out/bin/verilator"
export PATH="$out/bin:$PATH"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$out/m$id"
  local start=$SECONDS
  # A unit test that failed unmutated in make test of this build folder kills nothing
  local base_rc="$BUILD_DIR/tests/unit/${test#unit:}.rc"
  if [[ "$test" == unit:* ]] && [ -f "$base_rc" ] && [ "$(cat "$base_rc")" != 0 ]; then
    echo "NOBASE m$id $unit ($test fails unmutated in make test, see $BUILD_DIR/tests/unit/${test#unit:}.log)"
    return 1
  fi
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # Locate the line: followed through git from the commit that drew it, else at its recorded
  # number, else the one line with the same text
  local at="" moved=""
  if git -C "$root" rev-parse --git-dir >/dev/null 2>&1; then
    moved=$(python3 "$root/dv/mutants/follow_line.py" "$root" \
      "$(printf '\n%s\t%s\t' "$id" "$unit")" "$file" "$line" 2>/dev/null) || moved=""
  fi
  if [ -n "$moved" ] && [ "$moved" != 0 ] &&
    [ "$(sed -n "${moved}p" "$copy/$file" | sed 's/^[[:space:]]*//')" = "$old" ]; then
    at=$moved
  elif [ -z "$moved" ] && [ "$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')" = "$old" ]; then
    at=$line
  elif [ -z "$moved" ]; then
    local hits
    hits=$(awk -v want="$old" '{ s = $0; sub(/^[[:space:]]+/, "", s); if (s == want) print NR }' "$copy/$file")
    [ "$(echo "$hits" | grep -c .)" -eq 1 ] && at=$hits
  fi
  if [ -z "$at" ]; then
    echo "GONE m$id $unit $file:$line"
    return 1
  fi
  NEW="$new" AT="$at" awk '{ if (NR == ENVIRON["AT"]) { match($0, /^[[:space:]]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"] } else print }' \
    "$copy/$file" >"$copy/$file.mut" && mv "$copy/$file.mut" "$copy/$file"

  # A unit bench stops at its first failing configuration (FAIL_FAST), which is enough to kill.
  # A mutant listed in benches.txt first builds only the benches named there, and the whole test
  # runs when they do not kill it.
  local log="$copy/test.log" rc
  case "$test" in
    unit:*)
      if [ ! -f "$copy/dv/unit/${test#unit:}/run.sh" ]; then
        echo "NOTEST m$id $unit ($test has no run.sh)"
        return 1
      fi
      local benches=""
      [ -f "$benches_list" ] && benches=$(awk -v m="m$id" '$1 == m { $1 = ""; sub(/^ +/, ""); print }' "$benches_list")
      rc=0
      if [ -n "$benches" ]; then
        (cd "$copy" && BUILD_DIR="$copy/build" JOBS=1 FAIL_FAST=1 BENCHES="$benches" \
          timeout "$MUTANT_TIMEOUT" bash "dv/unit/${test#unit:}/run.sh") >"$log" 2>&1
        rc=$?
        [ "$rc" -eq 0 ] && echo "NOTE benches $benches did not kill m$id, running all of $test" >>"$log"
      fi
      if [ -z "$benches" ] || [ "$rc" -eq 0 ]; then
        (cd "$copy" && BUILD_DIR="$copy/build" JOBS=1 FAIL_FAST=1 \
          timeout "$MUTANT_TIMEOUT" bash "dv/unit/${test#unit:}/run.sh") >>"$log" 2>&1
        rc=$?
      fi
      ;;
    top:*)
      local spec=${test#top:}
      (cd "$copy" && BUILD_DIR="$copy/build" JOBS=1 UNITS=none TEST_BUILDS="${spec%%:*}" \
        TESTS="^${spec#*:}\$" timeout "$MUTANT_TIMEOUT" bash dv/run_tests.sh) >"$log" 2>&1
      rc=$?
      ;;
    *)
      echo "NOTEST m$id $unit ($test)"
      return 1
      ;;
  esac
  local took=$((SECONDS - start))
  amb_cpu "$copy/cpu.times"
  echo "m$id $test $took $rc $amb_cpu_seconds" >>"$out/times.txt"
  # A Verilator or C++ error in any build log means the mutant does not build.
  if grep -lsqE '^%Error|: error: ' $(find "$copy/build" -name build.log 2>/dev/null) /dev/null ||
    { grep -qE '%Error|error: |Error-' "$log" && ! grep -qE '^(PASS|FAIL|KNOWN)|TEST (PASSED|FAILED)' "$log"; }; then
    echo "NOBUILD m$id $unit $file:$at"
    return 1
  fi
  if [ "$rc" -eq 124 ]; then
    echo "TIMEOUT m$id $unit $file:$at (wall clock after ${MUTANT_TIMEOUT}s, no kill)"
    return 1
  fi
  if [ "$rc" -ne 0 ]; then
    echo "KILLED m$id $unit $file:$at by $test in ${took}s: $(grep -m1 -E 'ERROR|FAIL|%Error|%Fatal' "$log")"
    cp "$log" "$out/m$id.log"
    rm -rf "$copy"
    return 0
  fi
  # A survivor with an equivalence proof in dv/mutants/eqy is proved against the unmutated tree
  local proof="$root/dv/mutants/eqy/m$id.eqy"
  if [ -f "$proof" ]; then
    sed -e "s|@GOLD@|$root|g" -e "s|@GATE@|$copy|g" "$proof" >"$copy/m$id.eqy"
    if (cd "$copy" && timeout "${MUTANT_TIMEOUT:-1800}" eqy -f "m$id.eqy") >"$copy/eqy.log" 2>&1 &&
      grep -q "DONE (PASS" "$copy/eqy.log"; then
      echo "EQUIVALENT m$id $unit $file:$at ($old -> $new): proved by eqy, dv/mutants/eqy/m$id.eqy"
      return 0
    fi
    echo "SURVIVED m$id $unit $file:$at ($old -> $new) under $test, eqy proof failed (log: $copy/eqy.log)"
    return 1
  fi
  if [ -f "$waivers" ] && grep -qE "^m$id[[:space:]]" "$waivers"; then
    echo "WAIVED m$id $unit $file:$at: $(grep -E "^m$id[[:space:]]" "$waivers" | cut -f2-)"
    rm -rf "$copy"
    return 0
  fi
  echo "SURVIVED m$id $unit $file:$at ($old -> $new) under $test"
  return 1
}
export -f run_one amb_cpu
export root out waivers benches_list MUTANT_TIMEOUT BUILD_DIR

if [ ! -f "$table" ]; then
  echo "mutant table $table missing"
  echo "0 passed, 1 failed"
  exit 1
fi

# ORDER
# Longest first, so the last runs are short: a unit bench weighs what it took in the make test of
# this build folder, when one ran, and a top-level test weighs as the longest unit bench.
weight() {
  local test=$1 seconds=""
  case "$test" in
    unit:*) seconds=$(cat "$BUILD_DIR/tests/unit/${test#unit:}.seconds" 2>/dev/null) ;;
    top:*) seconds=$(cat "$BUILD_DIR"/tests/unit/*.seconds 2>/dev/null | sort -n | tail -n 1) ;;
  esac
  echo "${seconds:-0}"
}
rm -f "$out/times.txt"
results=$(tail -n +2 "$table" | while IFS=$'\t' read -r id unit kind file line old new test; do
  [ -n "$id" ] || continue
  if [ -n "${MUTANTS:-}" ] && ! [[ " $MUTANTS " == *" $id "* ]]; then continue; fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(weight "$test")" "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | sort -t$'\t' -k1,1nr -k2,2n | while IFS=$'\t' read -r _ id unit file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _)
echo "$results" | sort -V -k2,2
passed=$(echo "$results" | grep -cE '^(KILLED|WAIVED|EQUIVALENT)')
failed=$(echo "$results" | grep -cE '^(SURVIVED|GONE|NOBUILD|TIMEOUT|NOTEST|NOBASE)')
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
