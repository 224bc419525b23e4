[gold]
# Collar 4 of the default build: 39 stored bits, one 32-bit ECC lane as merge granule
read_slang --ignore-assertions --top amb_transparent -G SHAPE=amb_pkg::amb_build(0).shape[4] @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/collar/amb_scrub.sv @GOLD@/rtl/collar/amb_transparent.sv
prep -top amb_transparent
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_transparent -G SHAPE=amb_pkg::amb_build(0).shape[4] @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/collar/amb_scrub.sv @GATE@/rtl/collar/amb_transparent.sv
prep -top amb_transparent
memory_map
opt_clean

# The extra pass of gran_bits writes bit DataW of a DataW-bit vector, which does not exist, so
# every merge mask is unchanged.
# Every flop output is matched, so no partition holds a flop behind another, and two steps cover
# one. sat cannot fail a partition that holds a flop: its undefined initial state contradicts the
# defined start of the gate's flops, so its base case has no model and a difference there ends as
# unknown. sby decides what sat leaves open, with a counterexample.
# sat never checks its base case once a partition holds a flop, and its induction step alone
# passed a changed reset value, so sby checks every partition from the initial state first.
[strategy sby]
use sby
depth 2
engine smtbmc yices

[strategy sat]
use sat
depth 2
