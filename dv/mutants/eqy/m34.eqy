[gold]
# The decoder at all four lane widths, two lanes each. It has no register, so the wrapper registers
# its outputs and a difference in it reaches a flop.
read_slang --ignore-assertions --top amb_ecc_dec_widths @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/pkg/amb_ecc_pkg.sv @GOLD@/rtl/collar/amb_ecc_dec.sv @GOLD@/dv/mutants/eqy/m34_top.sv
prep -top amb_ecc_dec_widths
flatten
opt_clean

[gate]
read_slang --ignore-assertions --top amb_ecc_dec_widths @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/pkg/amb_ecc_pkg.sv @GATE@/rtl/collar/amb_ecc_dec.sv @GATE@/dv/mutants/eqy/m34_top.sv
prep -top amb_ecc_dec_widths
flatten
opt_clean

# The extra pass of the row function writes bit N of an N-bit mask, which does not exist, so the
# masks and the syndromes built from them are unchanged.
# Every flop output is matched, so no partition holds a flop behind another, and two steps cover
# one. sat never checks its base case once a partition holds a flop, so a difference there ends as
# unknown and sby decides it with a counterexample, but a changed reset value or a flop with a
# constant next state can pass sat's induction step alone. Neither can come from this mutant: it
# changes the decoder's combinational logic, and the wrapper's flops are the same in gold and gate.
# sby first would check every partition from the initial state, at about 25 CPU minutes a run.
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
