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
# one. sat cannot fail a partition that holds a flop: its undefined initial state contradicts the
# defined start of the gate's flops, so its base case has no model and a difference there ends as
# unknown. sby decides what sat leaves open, with a counterexample.
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
