[gold]
read_slang --ignore-assertions --top amb_bira_rowcol @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/common/amb_ram_1r1w.sv @GOLD@/rtl/collar/amb_addr_scramble.sv @GOLD@/rtl/collar/amb_bira_rowcol.sv
prep -top amb_bira_rowcol
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_bira_rowcol @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/common/amb_ram_1r1w.sv @GATE@/rtl/collar/amb_addr_scramble.sv @GATE@/rtl/collar/amb_bira_rowcol.sv
prep -top amb_bira_rowcol
memory_map
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc yices
