[gold]
read_slang --ignore-assertions --top amb_apb_command -G CFG=amb_pkg::amb_build(0) @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/hub/amb_apb_pkg.sv @GOLD@/rtl/hub/amb_apb_command.sv
prep -top amb_apb_command
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_apb_command -G CFG=amb_pkg::amb_build(0) @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/hub/amb_apb_pkg.sv @GATE@/rtl/hub/amb_apb_command.sv
prep -top amb_apb_command
memory_map
opt_clean

# The extra pass of ecc_lanes_table reads the shape after the last collar, which has no ECC, so
# the EccLanes table is unchanged.
# The two netlists differ at most in the EccLanes constant, so one partition holds the module and
# one SAT call settles it instead of one per output bit.
[collect amb_apb_command]
group /.*/

[strategy sat]
use sat
depth 2
