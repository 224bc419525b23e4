[gold]
# Default build
read_slang --ignore-assertions --top amb_apb_command -G CFG=amb_pkg::amb_build(0) @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/hub/amb_apb_pkg.sv @GOLD@/rtl/hub/amb_apb_command.sv
prep -top amb_apb_command
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_apb_command -G CFG=amb_pkg::amb_build(0) @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/hub/amb_apb_pkg.sv @GATE@/rtl/hub/amb_apb_command.sv
prep -top amb_apb_command
memory_map
opt_clean

# The extra pass of ecc_lanes_table reads shape[num_collars], which cfg_base leaves zero and so
# without ECC, and in a 64-collar build it could only write t[64], which does not exist. The
# EccLanes table is unchanged.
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
