[gold]
# The order flops exist only on 1R1W ports, and collar 15 of the default build is the smallest
read_slang --ignore-assertions --top amb_collar_port -G SHAPE=amb_pkg::amb_build(0).shape[15] @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/collar/amb_addr_scramble.sv @GOLD@/rtl/collar/amb_repair_steer.sv @GOLD@/rtl/collar/amb_word_cam.sv @GOLD@/rtl/collar/amb_transparent.sv @GOLD@/rtl/collar/amb_collar_port.sv
prep -top amb_collar_port
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_collar_port -G SHAPE=amb_pkg::amb_build(0).shape[15] @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/collar/amb_addr_scramble.sv @GATE@/rtl/collar/amb_repair_steer.sv @GATE@/rtl/collar/amb_word_cam.sv @GATE@/rtl/collar/amb_transparent.sv @GATE@/rtl/collar/amb_collar_port.sv
prep -top amb_collar_port
flatten
memory_map
opt_clean

# The port keeps both readies low in reset and in the first cycle after it, which is where the
# order flops' reset values act. These nets therefore stay inside one partition with running_q
# instead of being cut, and the readies are proved as one group.
[match amb_collar_port]
gold-nomatch running_q
gold-nomatch usable
gold-nomatch open_base
gold-nomatch rd_want
gold-nomatch wr_want
gold-nomatch rd_ready
gold-nomatch wr_ready
gold-nomatch rd_order_hold
gold-nomatch func_rd_go
gold-nomatch func_wr_go
gold-nomatch u_transparent.usable
gold-nomatch u_transparent.rd_want
gold-nomatch u_transparent.rd_accept
gold-nomatch u_transparent.wr_want
gold-nomatch u_transparent.wr_accept
gold-nomatch u_transparent.rd_order_hold
gold-nomatch u_transparent.g_order.wr_wait_q

[collect amb_collar_port]
group func_rsp
# Wide buses are proved as one partition each, which costs far less than one per bit
group mem_req
group spare_req
group test_rd
group rd_ret
group rd_pipe_d
group rd_pipe_q
group u_word_cam.entry_addr
group u_word_cam.look_addr
group cam_look_addr

[strategy sat]
use sat
depth 2

# The sat strategy reports a reset-value difference as unknown, not as a failure, so sby decides
# whatever sat leaves open.
[strategy sby]
use sby
depth 3
engine smtbmc yices
