[gold]
# Collar 4 of the default build: one 32-bit ECC lane
read_slang --ignore-assertions --top amb_scrub -G SHAPE=amb_pkg::amb_build(0).shape[4] @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/collar/amb_scrub.sv
prep -top amb_scrub
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_scrub -G SHAPE=amb_pkg::amb_build(0).shape[4] @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/collar/amb_scrub.sv
prep -top amb_scrub
memory_map
opt_clean

# The extra pass of the insert loop reads and writes entry Entries of the queue, which does not
# exist, so the queue's next state is unchanged.

# sat never checks its base case once a partition holds a flop, so sby runs first.
[strategy sby]
use sby
depth 2
engine smtbmc yices

[strategy sat]
use sat
depth 2
