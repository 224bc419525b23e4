#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run the test that should catch it.
set -u -o pipefail
if [ -n "${MUTANT_TABLE:-}" ]; then
  MUTANT_TABLE=$(realpath "$MUTANT_TABLE")
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
# shellcheck source=dv/lib.sh
. dv/lib.sh
# shellcheck source=dv/mutants/verdict.sh
. dv/mutants/verdict.sh
amb_build_dir
amb_ccache
# MUTANT_TABLE replaces the table, for a planted row in a throwaway copy; MUTANTS picks rows by
# id, for example MUTANTS="1 3 31"
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.txt
benches_list=$root/dv/mutants/benches.txt
out=$BUILD_DIR/mutants
jobs=${JOBS:-2}
# A mutant run normally takes under a minute; the limit sits far above that, so only a hang
# reaches it, and a hang is no kill.
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-1800}
mkdir -p "$out"

# MUTANT BUILDS
# A mutant's bench is built exactly as make test builds it: the unit scripts build through
# amb_unit_build of dv/lib.sh, which runs Verilator from the tree root on relative paths and
# compiles each generated file on its own, so the copy's C++ equals make test's wherever the
# mutated line does not act, and those files come from the compiler cache that make test filled
# in this build folder. A flag of its own here (a define,
# another optimisation level or grouping) would change every file and miss the cache.
command -v verilator >/dev/null 2>&1 || {
  echo "FAIL verilator not found"
  echo "0 passed, 1 failed"
  exit 1
}

# ONE MUTANT
# Runs in the folder $copy, which the caller names; what is kept of a run that is not a kill is
# moved to $out/m<id> at the end.
run_one() {
  local copy=$1 id=$2 unit=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local keep="$out/m$id"
  local start=$SECONDS cpu0
  rm -rf "$keep" "$out/m$id.log"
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
  # A mutant listed in benches.txt first runs its bench script with the settings given there (one
  # bench, build or configuration), and the whole test runs when that does not kill it.
  local log="$copy/test.log" rc
  amb_cpu "$copy/cpu.times"
  cpu0=$amb_cpu_seconds
  case "$test" in
    unit:*)
      if [ ! -f "$copy/dv/unit/${test#unit:}/run.sh" ]; then
        echo "NOTEST m$id $unit ($test has no run.sh)"
        return 1
      fi
      local -a settings=()
      [ -f "$benches_list" ] &&
        read -r -a settings < <(awk -v m="m$id" '$1 == m { $1 = ""; print }' "$benches_list")
      # A comma stands for a space in a list, for example BUILDS=0,1
      settings=("${settings[@]//,/ }")
      local setting
      for setting in "${settings[@]}"; do
        if ! [[ "$setting" =~ ^[A-Z_]+= ]]; then
          echo "NOTEST m$id $unit (benches.txt: '$setting' is no VARIABLE=value)"
          return 1
        fi
      done
      # A row with an equivalence proof is decided by the proof, and a waived row by its waiver, so
      # the test of either runs only as set, which still builds and runs the mutated tree
      local decided=""
      [ -f "$root/dv/mutants/eqy/m$id.eqy" ] && decided=proof
      [ -f "$waivers" ] && grep -qE "^m$id[[:space:]]" "$waivers" && decided=waiver
      rc=0
      if [ "${#settings[@]}" -gt 0 ]; then
        (cd "$copy" && BUILD_DIR="$copy/build" JOBS=1 FAIL_FAST=1 \
          timeout -k 30 "$MUTANT_TIMEOUT" env "${settings[@]}" bash "dv/unit/${test#unit:}/run.sh") >"$log" 2>&1
        rc=$?
        [ "$rc" -eq 0 ] && [ -z "$decided" ] &&
          echo "NOTE ${settings[*]} did not kill m$id, running all of $test" >>"$log"
      fi
      if [ "${#settings[@]}" -eq 0 ] || { [ "$rc" -eq 0 ] && [ -z "$decided" ]; }; then
        (cd "$copy" && BUILD_DIR="$copy/build" JOBS=1 FAIL_FAST=1 \
          timeout -k 30 "$MUTANT_TIMEOUT" bash "dv/unit/${test#unit:}/run.sh") >>"$log" 2>&1
        rc=$?
      fi
      ;;
    top:*)
      local spec=${test#top:}
      (cd "$copy" && BUILD_DIR="$copy/build" JOBS=1 UNITS=none TEST_BUILDS="${spec%%:*}" \
        TESTS="^${spec#*:}\$" timeout -k 30 "$MUTANT_TIMEOUT" bash dv/run_tests.sh) >"$log" 2>&1
      rc=$?
      ;;
    *)
      echo "NOTEST m$id $unit ($test)"
      return 1
      ;;
  esac
  local took=$((SECONDS - start))
  amb_cpu "$copy/cpu.times"
  echo "m$id $test $took $rc $((amb_cpu_seconds - cpu0))" >>"$out/times.txt"
  mutant_classify "$copy/build" "$rc"
  # Verilator lists the sources it read in each build's __ver.d. A test whose builds never read
  # the mutated file ran nothing of the mutant, whatever its result.
  if [ "$mutant_verdict" = KILLED ] || [ "$mutant_verdict" = RAN ]; then
    if ! mutant_read "$copy" "$file"; then
      keep_copy "$copy" "$keep"
      echo "NOTEST m$id $unit ($test${settings:+ with ${settings[*]}} builds no $file; kept in $keep)"
      return 1
    fi
  fi
  case "$mutant_verdict" in
    NOBUILD)
      keep_copy "$copy" "$keep"
      echo "NOBUILD m$id $unit $file:$at: $mutant_evidence (kept in $keep)"
      return 1
      ;;
    TIMEOUT)
      keep_copy "$copy" "$keep"
      echo "TIMEOUT m$id $unit $file:$at (wall clock after ${MUTANT_TIMEOUT}s, no kill; kept in $keep)"
      return 1
      ;;
    NOVERDICT)
      keep_copy "$copy" "$keep"
      echo "NOVERDICT m$id $unit $file:$at under $test: $mutant_evidence (kept in $keep)"
      return 1
      ;;
    KILLED)
      echo "KILLED m$id $unit $file:$at by $test in ${took}s: $mutant_evidence"
      cp "$log" "$out/m$id.log"
      rm -rf "$copy"
      return 0
      ;;
  esac
  # A survivor with an equivalence proof in dv/mutants/eqy is proved against the unmutated tree
  local proof="$root/dv/mutants/eqy/m$id.eqy"
  if [ -f "$proof" ]; then
    sed -e "s|@GOLD@|$root|g" -e "s|@GATE@|$copy|g" "$proof" >"$copy/m$id.eqy"
    local proof_start=$SECONDS proof_rc=0
    amb_cpu "$copy/cpu.times"
    cpu0=$amb_cpu_seconds
    (cd "$copy" && timeout "${MUTANT_TIMEOUT:-1800}" eqy -f "m$id.eqy") >"$copy/eqy.log" 2>&1 || proof_rc=$?
    amb_cpu "$copy/cpu.times"
    echo "m$id eqy $((SECONDS - proof_start)) $proof_rc $((amb_cpu_seconds - cpu0))" >>"$out/times.txt"
    if [ "$proof_rc" -eq 0 ] && grep -q "DONE (PASS" "$copy/eqy.log"; then
      keep_copy "$copy" "$keep"
      echo "EQUIVALENT m$id $unit $file:$at ($old -> $new): proved by eqy, dv/mutants/eqy/m$id.eqy"
      return 0
    fi
    keep_copy "$copy" "$keep"
    echo "SURVIVED m$id $unit $file:$at ($old -> $new) under $test, eqy proof failed (log: $keep/eqy.log)"
    return 1
  fi
  if [ -f "$waivers" ] && grep -qE "^m$id[[:space:]]" "$waivers"; then
    echo "WAIVED m$id $unit $file:$at: $(grep -E "^m$id[[:space:]]" "$waivers" | cut -f2-)"
    rm -rf "$copy"
    return 0
  fi
  keep_copy "$copy" "$keep"
  echo "SURVIVED m$id $unit $file:$at ($old -> $new) under $test (kept in $keep)"
  return 1
}
# Whether a Verilator build under COPY/build read FILE of the copy, whose path the .f lists may
# give relative to their own folder
mutant_read() {
  local copy=$1 file=$2 want dep
  want=$(realpath -m "$copy/$file")
  while read -r dep; do
    [[ "$dep" == /* ]] || dep="$copy/$dep"
    [ "$(realpath -m "$dep")" = "$want" ] && return 0
  done < <(find "$copy/build" -name '*__ver.d' -exec cat {} + 2>/dev/null | tr ' ' '\n' |
    grep -F "$(basename "$file")")
  return 1
}
keep_copy() {
  rm -rf "$2"
  mv "$1" "$2"
}
# GROUPS
# The rows of one test run one after the other in one worker, in the folder $out/run/<test>, so
# that their generated C++ has the same paths and ccache serves what a mutant leaves unchanged.
# Groups run side by side, JOBS at a time.
run_group() {
  local copy="" id unit file line old new test
  while IFS=$'\t' read -r id unit file line old new test; do
    [ -n "$id" ] || continue
    if [ -z "$copy" ]; then
      copy=$id
      continue
    fi
    run_one "$copy" "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  done <<<"$1"
  rm -rf "$copy"
}
export -f run_one run_group keep_copy mutant_read amb_cpu mutant_classify
export root out waivers benches_list MUTANT_TIMEOUT BUILD_DIR MUTANT_KILL_RE MUTANT_BUILD_ERROR_RE

if [ ! -f "$table" ]; then
  echo "mutant table $table missing"
  echo "0 passed, 1 failed"
  exit 1
fi

# ORDER
# Longest first, so the last runs are short: a unit bench weighs what it took in the make test of
# this build folder, when one ran (else 1), and a top-level test weighs as the longest unit bench;
# a test weighs the sum of its rows.
weight() {
  local test=$1 seconds=""
  case "$test" in
    unit:*) seconds=$(cat "$BUILD_DIR/tests/unit/${test#unit:}.seconds" 2>/dev/null) ;;
    top:*) seconds=$(cat "$BUILD_DIR"/tests/unit/*.seconds 2>/dev/null | sort -n | tail -n 1) ;;
  esac
  echo "${seconds:-1}"
}
# The classification of the runs is checked first, on recorded logs
if ! bash "$root/dv/mutants/verdict_test.sh" >"$out/verdict_test.log" 2>&1; then
  grep '^FAIL' "$out/verdict_test.log"
  echo "FAIL mutant verdict self-test, see $out/verdict_test.log"
  echo "0 passed, 1 failed"
  exit 1
fi
rm -f "$out/times.txt"
rows=$(tail -n +2 "$table" | while IFS=$'\t' read -r id unit kind file line old new test; do
  [ -n "$id" ] || continue
  if [ -n "${MUTANTS:-}" ] && ! [[ " $MUTANTS " == *" $id "* ]]; then continue; fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(weight "$test")" "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done)
selected=$(echo "$rows" | grep -c .)
# One record per test: its folder, then its rows by id; the heaviest test starts first
results=$(echo "$rows" | awk -F'\t' -v OFS='\t' 'NF { w[$8] += $1 } END { for (t in w) print w[t], t }' |
  sort -t$'\t' -k1,1nr -k2,2 | while IFS=$'\t' read -r _ test; do
    printf '%s\n' "$out/run/${test//[^A-Za-z0-9_]/_}"
    echo "$rows" | awk -F'\t' -v t="$test" -v OFS='\t' '$8 == t { print $2, $3, $4, $5, $6, $7, $8 }' |
      sort -t$'\t' -k1,1n
    printf '\0'
  done | xargs -0 -n 1 -P "$jobs" bash -c 'run_group "$1"' _)
echo "$results" | grep . | sort -V -k2,2
# Every selected row counts: one that printed no verdict fails
passed=$(echo "$results" | grep -cE '^(KILLED|WAIVED|EQUIVALENT) ')
if [ "$(echo "$results" | grep -c .)" -ne "$selected" ]; then
  echo "FAIL $selected rows selected, $(echo "$results" | grep -c .) verdicts printed"
fi
failed=$((selected - passed))
if [ "$selected" -eq 0 ]; then
  echo "FAIL no mutant row selected from $table"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
