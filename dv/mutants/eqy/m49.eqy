[gold]
# Collar 15 of the default build has no ECC, and the mutated tie-off exists only there
read_slang --ignore-assertions --top amb_collar_port -G SHAPE=amb_pkg::amb_build(0).shape[15] @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/pkg/amb_ecc_pkg.sv @GOLD@/rtl/collar/amb_addr_scramble.sv @GOLD@/rtl/collar/amb_repair_steer.sv @GOLD@/rtl/collar/amb_word_cam.sv @GOLD@/rtl/collar/amb_ecc_enc.sv @GOLD@/rtl/collar/amb_ecc_dec.sv @GOLD@/rtl/collar/amb_collar_ecc.sv @GOLD@/rtl/collar/amb_scrub.sv @GOLD@/rtl/collar/amb_transparent.sv @GOLD@/rtl/collar/amb_collar_port.sv
prep -top amb_collar_port
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_collar_port -G SHAPE=amb_pkg::amb_build(0).shape[15] @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/pkg/amb_ecc_pkg.sv @GATE@/rtl/collar/amb_addr_scramble.sv @GATE@/rtl/collar/amb_repair_steer.sv @GATE@/rtl/collar/amb_word_cam.sv @GATE@/rtl/collar/amb_ecc_enc.sv @GATE@/rtl/collar/amb_ecc_dec.sv @GATE@/rtl/collar/amb_collar_ecc.sv @GATE@/rtl/collar/amb_scrub.sv @GATE@/rtl/collar/amb_transparent.sv @GATE@/rtl/collar/amb_collar_port.sv
prep -top amb_collar_port
flatten
memory_map
opt_clean

# Without ECC the online engine has no scrub side, so the corrected-response flag has no load.
# The flag itself, also as the engine's input, is left unmatched.
[match amb_collar_port]
gold-nomatch rsp_corrected
gold-nomatch u_transparent.rsp_corrected

[strategy sat]
use sat
depth 2

# sat never checks its base case once a partition holds a flop, so sby decides what it leaves open,
# but a changed reset value or a flop with a constant next state can pass sat's induction step
# alone (a planted reset value of running_q did). The mutant changes a tie-off without a load and
# no flop, so that cannot happen here. sby first costs about 25 CPU minutes a run.
[strategy sby]
use sby
depth 2
engine smtbmc yices
