[gold]
read_slang --ignore-assertions --top amb_bira_alloc @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/collar/amb_bira_alloc.sv
prep -top amb_bira_alloc
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_bira_alloc @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/collar/amb_bira_alloc.sv
prep -top amb_bira_alloc
memory_map
opt_clean

# The extra level of the count tree adds nothing: its partner index 2**TreeLevels is past the
# last IO, so the counter is the same circuit.
# sat never checks its base case once a partition holds a flop, and its induction step alone
# passed a changed reset value, so sby checks every partition from the initial state first.
[strategy sby]
use sby
depth 2
engine smtbmc yices

[strategy sat]
use sat
depth 2
