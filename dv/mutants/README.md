# Mutants

Every row of `mutants.tsv` is a deliberate test bug: a one-line fault in the RTL that one named test
must catch. `run_mutants.sh` (`make mutants`) applies each row to a copy of the tree, never to the
product, and runs its test there. A mutant is killed when the test fails, including by its cycle
watchdog or an assertion. A build error or a wall-clock time-out is not a kill.

`draw.sh UNIT` draws a unit's share of lines once with `shuf` from a fixed seed, skipping comments,
declarations and assertions, and picks each line's fault from a fixed operator list. Its kind column
is the script's own split into control and data lines. A unit is drawn in the landing where its own
tests first pass, and later draws only add rows. A row leaves the table only when it does not build
or its line is gone. At most two survivors may be waived, each with a reason, in `waivers.txt`.

`units.txt` gives each unit's share, its test and its files. Redundancy analysis, the repair chain
and fuses, and the online test are not built, so their shares are not drawn yet.
