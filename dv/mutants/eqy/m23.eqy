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

[strategy sby]
use sby
depth 2
engine smtbmc yices
