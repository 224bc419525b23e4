[gold]
# The order flops exist only on 1R1W ports, and collar 15 of the default build is the smallest.
# prep is not used, because its opt_merge would give both readies one open_base && !steal term,
# and the read ready would then read the write ready's port bit, which eqy always cuts.
read_slang --ignore-assertions --top amb_collar_port -G SHAPE=amb_pkg::amb_build(0).shape[15] @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/collar/amb_addr_scramble.sv @GOLD@/rtl/collar/amb_repair_steer.sv @GOLD@/rtl/collar/amb_word_cam.sv @GOLD@/rtl/collar/amb_transparent.sv @GOLD@/rtl/collar/amb_collar_port.sv
hierarchy -top amb_collar_port
proc
flatten
opt_expr -keepdc
opt_clean
memory_collect
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_collar_port -G SHAPE=amb_pkg::amb_build(0).shape[15] @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/collar/amb_addr_scramble.sv @GATE@/rtl/collar/amb_repair_steer.sv @GATE@/rtl/collar/amb_word_cam.sv @GATE@/rtl/collar/amb_transparent.sv @GATE@/rtl/collar/amb_collar_port.sv
hierarchy -top amb_collar_port
proc
flatten
opt_expr -keepdc
opt_clean
memory_collect
memory_map
opt_clean

# The mutated reset value of wr_wait_q raises the read order hold only in reset and in the first
# cycle after it, while running_q keeps the port closed, and both requests are low then, so
# wr_first_q never sees it. The flop and the hold are left unmatched, and so are the nets from
# running_q to the requests, so that each partition that reads the hold also holds running_q
# instead of a free cut.
[match amb_collar_port]
gold-nomatch u_transparent.g_order.wr_wait_q
gold-nomatch rd_order_hold
gold-nomatch u_transparent.rd_order_hold
gold-nomatch running_q
gold-nomatch usable
gold-nomatch u_transparent.usable
gold-nomatch open_base
gold-nomatch rd_want
gold-nomatch wr_want
gold-nomatch u_transparent.rd_want
gold-nomatch u_transparent.wr_want

[strategy sat]
use sat
depth 2

# sat never checks its base case once a partition holds a flop, so sby decides what it leaves
# open. The flops that read wr_wait_q agree from the second cycle after reset, so induction
# closes at depth 3, and a flop input is compared one cycle after it is set.
[strategy sby]
use sby
depth 3
engine smtbmc yices
