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

The rows of one test run one after the other in `$BUILD_DIR/mutants/run/<test>`, and Verilator's
C++ files are compiled one by one (`--output-groups 0`) through ccache, so a mutant compiles again
only the files that its line changes. `times.txt` there gives each row's test, seconds, exit code
and CPU seconds.

`draw.sh UNIT` draws a unit's share of lines once with `shuf` from a fixed seed, skipping comments,
declarations and assertions, and picks each line's fault from a fixed operator list. Its kind column
is the script's own split into control and data lines. A unit is drawn once its own tests pass, and
later draws only add rows. A row leaves the table only when it does not build
or its line is gone. At most two survivors may be waived, each with a reason, in `waivers.txt`.

`units.txt` gives each unit's share, its test and its files. A file written as `FILE@COMMIT` offers
only the lines added or changed since that commit, so that a unit added to an existing module draws
from its own lines (the ECC units name the last commit before ECC).
