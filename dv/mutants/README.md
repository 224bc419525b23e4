# Mutants

Every row of `mutants.tsv` is a deliberate test bug: a one-line fault in the RTL that one named test
must catch. `run_mutants.sh` (`make mutants`) applies each row to a copy of the tree, never to the
product, and runs its test there. A mutant is killed when the test fails and a simulation log of
the copy holds the bench's own failure report (an ERROR or FAIL line from a check or the cycle
watchdog, a failed assertion, a `$fatal`). A build error or a run with no simulation is NOBUILD, a
wall-clock time-out is TIMEOUT, and a failed test without such a report is NOVERDICT: none is a
kill. `verdict.sh` holds these rules and `verdict_test.sh` checks them on recorded logs; the runner
runs it first. `MUTANTS="1 3"` picks rows, and `MUTANT_TABLE` names a throwaway table for a planted
row.

A mutant's bench is built exactly as make test builds it. The unit scripts run Verilator from the
tree root on relative paths and compile each generated file on its own (`--output-groups 0`), so
the copy's C++ equals make test's except where the mutated line acts, and the runner, after make
test in the same build folder, takes the other files from make test's ccache. The scripts leave
OPT_SLOW at its default (no `-O`, which is `-O0`) so that the slow precompiled header has a cache
entry apart from the fast one: gcc writes a different header on every compile, and files compiled
against the other header would miss. A line that adds or removes a variable changes the model's
header, which every file includes, and then the whole bench compiles again. The benches that
stop at their first failed check under `AMB_FAIL_FAST` are built with it in make test too, because a
define of the runner's own would change every file; a passing run never reaches it. `FAIL_FAST=1`
stops the bench script at its first failing configuration. The rows of one test run one after the
other in `$BUILD_DIR/mutants/run/<test>`. `times.txt` there gives each row's test, seconds, exit
code and CPU seconds, and a line per eqy proof with its seconds, exit code and CPU seconds.

`benches.txt` gives a row settings of its bench script (`BENCHES`, `BUILDS`, `SEEDS` and the like)
that pick the bench or configuration that kills it; the whole test runs when they do not. A row
with a proof in `eqy/` or a waiver runs only its settings, because the proof or the waiver decides
it. After a run the runner reads the sources of every build from Verilator's `__ver.d` files, and a
row whose builds never read the mutated file fails as NOTEST, killed or not.

`draw.sh UNIT` draws a unit's share of lines once with `shuf` from a fixed seed, skipping comments,
declarations and assertions, and picks each line's fault from a fixed operator list. Its kind column
is the script's own split into control and data lines. A unit is drawn once its own tests pass, and
later draws only add rows. A row leaves the table only when it does not build
or its line is gone. At most two survivors may be waived, each with a reason, in `waivers.txt`.

`units.txt` gives each unit's share, its test and its files. A file written as `FILE@COMMIT` offers
only the lines added or changed since that commit, so that a unit added to an existing module draws
from its own lines (the ECC units name the last commit before ECC, the scrub units the last before
scrubbing). A line of the failure FIFO is run against the FIFO bench and a line of the online
controller against the online bench, whatever the unit's test.
