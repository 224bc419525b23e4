# Sourced by dv/mutants/run_mutants.sh and dv/mutants/verdict_test.sh.

# VERDICT
# Classes one finished mutant run from the exit code of its test and the logs that its benches left in the copy's build folder: each Verilator call writes build.log,
# and every other *.log there is a simulation's own output. Sets mutant_verdict and
# mutant_evidence (the line that decided it):
#   TIMEOUT   the wall clock ran out: timeout's 124, or 137 when it had to send KILL; never a kill
#   NOBUILD   a build log holds a Verilator or C++ error, or no simulation ran at all
#   KILLED    the test failed and a simulation log holds the bench's own failure report: an
#             ERROR or FAIL line (a failed check, or the cycle watchdog, which each bench
#             reports as ERROR or FAIL ... timeout/watchdog), a failed assertion, or a $fatal
#   NOVERDICT the test failed with no such report (a crash, a missing tool): not a kill
#   RAN       the test passed; the caller looks for a proof or a waiver
# How the bench script itself exits (stopped by AMB_FAIL_FAST, or a loop over seeds or builds)
# does not matter, nor what it prints: only the simulation logs count as a kill.
MUTANT_KILL_RE='(^|[^[:alnum:]_])(ERROR|FAIL|FAILED)([^[:alnum:]_]|$)|Assertion failed|%Fatal'
MUTANT_BUILD_ERROR_RE='^%Error|: error: |: fatal error: '

mutant_classify() {
  local build=$1 rc=$2
  local -a build_logs=() sim_logs=()
  local f hit
  mutant_verdict=""
  mutant_evidence=""
  if [ -d "$build" ]; then
    while IFS= read -r -d '' f; do
      build_logs+=("$f")
    done < <(find "$build" -name build.log -print0 | sort -z)
    while IFS= read -r -d '' f; do
      sim_logs+=("$f")
    done < <(find "$build" -name '*.log' ! -name build.log -print0 | sort -z)
  fi
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    mutant_verdict=TIMEOUT
    mutant_evidence="exit $rc from timeout"
    return 0
  fi
  for f in "${build_logs[@]}"; do
    hit=$(grep -m1 -E "$MUTANT_BUILD_ERROR_RE" "$f") || continue
    mutant_verdict=NOBUILD
    mutant_evidence="${f#"$build"/}: $hit"
    return 0
  done
  if [ "${#sim_logs[@]}" -eq 0 ]; then
    mutant_verdict=NOBUILD
    mutant_evidence="exit $rc and no simulation log"
    return 0
  fi
  if [ "$rc" -eq 0 ]; then
    mutant_verdict=RAN
    return 0
  fi
  for f in "${sim_logs[@]}"; do
    hit=$(grep -m1 -E "$MUTANT_KILL_RE" "$f") || continue
    mutant_verdict=KILLED
    mutant_evidence="${f#"$build"/}: $hit"
    return 0
  done
  mutant_verdict=NOVERDICT
  mutant_evidence="exit $rc and no failure reported in ${#sim_logs[@]} simulation log(s)"
}
