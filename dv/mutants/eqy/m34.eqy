[gold]
# The decoder at all four lane widths, two lanes each
read_slang --ignore-assertions --top amb_ecc_dec_widths @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/pkg/amb_ecc_pkg.sv @GOLD@/rtl/collar/amb_ecc_dec.sv @GOLD@/dv/mutants/eqy/m34_top.sv
prep -top amb_ecc_dec_widths
flatten
opt_clean

[gate]
read_slang --ignore-assertions --top amb_ecc_dec_widths @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/pkg/amb_ecc_pkg.sv @GATE@/rtl/collar/amb_ecc_dec.sv @GOLD@/dv/mutants/eqy/m34_top.sv
prep -top amb_ecc_dec_widths
flatten
opt_clean

# The extra pass of the row function writes bit N of an N-bit mask, which does not exist, so the
# masks and the syndromes built from them are unchanged.
# One partition holds the whole decoder, so one SAT call settles it instead of one per output bit.
[collect amb_ecc_dec_widths]
group /.*/

[strategy sat]
use sat
depth 1
