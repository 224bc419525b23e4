#!/usr/bin/env bash
# Checks mutant_classify of dv/mutants/verdict.sh on build folders laid out as the unit benches
# leave them, with log lines recorded from mutant runs. Prints one PASS or FAIL line per case and
# exits non-zero when one fails. run_mutants.sh runs it before the mutants.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
# shellcheck source=dv/mutants/verdict.sh
. "$here/verdict.sh"
tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT
failed=0

# CASES
# case NAME RC EXPECTED: lays out $tmp/NAME/build from the files written by the caller with put
put() {
  mkdir -p "$(dirname "$tmp/$1")"
  cat >"$tmp/$1"
}
check() {
  local name=$1 rc=$2 want=$3
  mutant_classify "$tmp/$name/build" "$rc"
  if [ "$mutant_verdict" = "$want" ]; then
    echo "PASS verdict $name: $mutant_verdict ${mutant_evidence:+($mutant_evidence)}"
  else
    echo "FAIL verdict $name: $mutant_verdict, expected $want ${mutant_evidence:+($mutant_evidence)}"
    failed=$((failed + 1))
  fi
}

# The access bench built, and its first seed stopped at its first error under AMB_FAIL_FAST;
# the bench script quotes the simulator's %Error line, which once read as a build error.
put access_fatal/build/unit_access/build0/build.log <<'EOF'
- V e r i l a t i o n   R e p o r t: Verilator 5.052 2026-09-05 rev conda-forge build
- Verilator: Built from 0.970 MB sources in 13 modules, into 6.380 MB in 15 C++ files needing 0.033 MB
EOF
put access_fatal/build/unit_access/build0/run_seed1.log <<'EOF'
-- online test registers and commands
13516426 ERROR FIFO_CLEAR accepted while online test is enabled
[13516426] %Fatal: tb_access.sv:566: Assertion failed in tb_access.check: AMB_FAIL_FAST: stopped at the first error
%Error: /tmp/m31/dv/unit/access/tb_access.sv:566: Verilog $stop
Aborting...
EOF
check access_fatal 1 KILLED

# An RTL assertion stopped the collar bench
put collar_assert/build/unit_collar/tb_amb_collar/build.log <<'EOF'
- Verilator: Walltime 20.101 s (elab=0.105, cvt=2.044, bld=17.952); cpu 2.230 s on 1 threads
EOF
put collar_assert/build/unit_collar/tb_amb_collar/run.log <<'EOF'
[1595] %Error: amb_collar_engine.sv:557: Assertion failed in tb_amb_collar.u_dual.u_collar.u_engine: amb_collar_engine: read resolved that was never committed
%Error: amb_collar_engine.sv:557: Verilog $stop
EOF
check collar_assert 1 KILLED

# The cycle watchdog of the scheduler bench
put sched_watchdog/build/unit_sched/b0/build.log </dev/null
put sched_watchdog/build/unit_sched/b0/run.log <<'EOF'
ERROR: watchdog, 400000 cycles without reaching the end
TEST FAILED: watchdog after 400000 cycles
EOF
check sched_watchdog 1 KILLED

# The engine bench ends with $fatal on its error count
put engine_fatal/build/unit_engine/build.log </dev/null
put engine_fatal/build/unit_engine/run.log <<'EOF'
[64x8] march_c                      FAIL
[3] %Fatal: amb_engine_tb.sv:170: Assertion failed in amb_engine_tb: amb_engine_tb: 2 errors
EOF
check engine_fatal 1 KILLED

# The mutated line does not parse: Verilator stops and no simulation runs
put syntax/build/unit_access/build0/build.log <<'EOF'
%Error: /tmp/m901/rtl/hub/amb_apb_command.sv:81:28: syntax error, unexpected ';'
%Error: Exiting due to 1 error(s)
EOF
check syntax 1 NOBUILD

# Verilator passed and the C++ compiler failed
put cxx/build/unit_fifo/n16_d64/build.log <<'EOF'
Vtb_amb_fail_fifo___024root__0.cpp:120:5: error: 'foo' was not declared in this scope
make: *** [Vtb_amb_fail_fifo.mk:61: Vtb_amb_fail_fifo___024root__0.o] Error 1
EOF
check cxx 2 NOBUILD

# A bench with an earlier passing configuration and a later one that does not build
put later_build/build/unit_sched/b0/build.log </dev/null
put later_build/build/unit_sched/b0/run.log <<'EOF'
TEST PASSED: 12 runs
EOF
put later_build/build/unit_sched/b99/build.log <<'EOF'
%Error-PINNOTFOUND: /tmp/m902/rtl/hub/amb_scheduler.sv:40:6: Pin not found: 'x'
EOF
check later_build 1 NOBUILD

# The test script failed before any bench ran
mkdir -p "$tmp/nothing/build"
check nothing 1 NOBUILD
check nothing_no_folder 127 NOBUILD

# The wall clock ran out: never a kill, even with an ERROR line in the log
put hang/build/unit_online/tb_amb_online/build.log </dev/null
put hang/build/unit_online/tb_amb_online/run.log <<'EOF'
ERROR tb_amb_online cycle 100: read data
EOF
check hang 124 TIMEOUT
check hang 137 TIMEOUT

# The simulation crashed without reporting a failed check
put crash/build/unit_bira/build.log </dev/null
put crash/build/unit_bira/run.log <<'EOF'
pass default c2 3072x64 ESP 2/2
EOF
check crash 139 NOVERDICT
check crash 1 NOVERDICT

# A survivor: every bench built and passed
put survivor/build/unit_online/tb_amb_online/build.log </dev/null
put survivor/build/unit_online/tb_amb_online/run.log <<'EOF'
  worst wait 2 cycles
PASS tb_amb_online
EOF
put survivor/build/unit_online/tb_amb_online_ctrl/build.log </dev/null
put survivor/build/unit_online/tb_amb_online_ctrl/run.log <<'EOF'
PASS tb_amb_online_ctrl
EOF
check survivor 0 RAN

# Words that hold FAIL or ERROR inside a name are no failure report
put names/build/unit_access/build0/build.log </dev/null
put names/build/unit_access/build0/run_seed1.log <<'EOF'
-- group states GSTATE_FAIL and GSTATE_PASS, INT_FAIL, ERRORS_SEEN register
PASS tb_access build 0: 2000 checks
EOF
check names 1 NOVERDICT

echo "verdict self-test: $failed failed"
[ "$failed" -eq 0 ]
