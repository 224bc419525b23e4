#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run the test that should catch it.
set -u -o pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
out=${BUILD_DIR:-build}/mutants
jobs=${JOBS:-2}
mkdir -p "$out"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$out/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # Locate the line: at its recorded number, else the one line with the same text
  local at=""
  if [ "$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')" = "$old" ]; then
    at=$line
  else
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

  local log="$copy/test.log" rc
  case "$test" in
    unit:*)
      (cd "$copy" && BUILD_DIR="$copy/build" timeout 900 bash "dv/unit/${test#unit:}/run.sh") >"$log" 2>&1
      rc=$?
      ;;
    top:*)
      local spec=${test#top:}
      (cd "$copy" && BUILD_DIR="$copy/build" JOBS=2 UNITS=none TEST_BUILDS="${spec%%:*}" \
        TESTS="^${spec#*:}\$" timeout 1800 bash dv/run_tests.sh) >"$log" 2>&1
      rc=$?
      ;;
    *)
      echo "NOTEST m$id $unit ($test)"
      return 1
      ;;
  esac
  if grep -qE '%Error|error: |Error-' "$log" && ! grep -qE '^(PASS|FAIL|KNOWN)|TEST (PASSED|FAILED)' "$log"; then
    echo "NOBUILD m$id $unit $file:$at"
    return 1
  fi
  if [ "$rc" -eq 124 ]; then
    echo "TIMEOUT m$id $unit $file:$at (wall clock, no kill)"
    return 1
  fi
  if [ "$rc" -ne 0 ]; then
    echo "KILLED m$id $unit $file:$at by $test"
    rm -rf "$copy"
    return 0
  fi
  if [ -f "$waivers" ] && grep -qE "^m$id[[:space:]]" "$waivers"; then
    echo "WAIVED m$id $unit $file:$at: $(grep -E "^m$id[[:space:]]" "$waivers" | cut -f2-)"
    return 0
  fi
  echo "SURVIVED m$id $unit $file:$at ($old -> $new) under $test"
  return 1
}
export -f run_one
export root out waivers

if [ ! -f "$table" ]; then
  echo "mutant table $table missing"
  echo "0 passed, 1 failed"
  exit 1
fi

results=$(tail -n +2 "$table" | while IFS=$'\t' read -r id unit kind file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _)
echo "$results" | sort -V
passed=$(echo "$results" | grep -cE '^(KILLED|WAIVED)')
failed=$(echo "$results" | grep -cE '^(SURVIVED|GONE|NOBUILD|TIMEOUT|NOTEST)')
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
