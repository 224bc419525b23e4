[gold]
read_slang --ignore-assertions --top amb_collar_engine @GOLD@/rtl/pkg/amb_pkg.sv @GOLD@/rtl/collar/amb_addr_scramble.sv @GOLD@/rtl/collar/amb_addr_gen.sv @GOLD@/rtl/collar/amb_data_gen.sv @GOLD@/rtl/collar/amb_collar_engine.sv
prep -top amb_collar_engine
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top amb_collar_engine @GATE@/rtl/pkg/amb_pkg.sv @GATE@/rtl/collar/amb_addr_scramble.sv @GATE@/rtl/collar/amb_addr_gen.sv @GATE@/rtl/collar/amb_data_gen.sv @GATE@/rtl/collar/amb_collar_engine.sv
prep -top amb_collar_engine
flatten
memory_map
opt_clean

# cur_valid_q matters only while busy_q, stall_q, addr_valid_q or the pause bit of cur_q is set, and
# none of them can be set before a start, an abort or a rerun clears it. These registers and the
# nets between them are proved as one group, so that the solver sees this relation. want_same
# differs before the first start but reaches want only through busy_q, so it is left unmatched.
[match amb_collar_engine]
gold-nomatch cur_valid_q
gold-nomatch want_same

[collect amb_collar_engine]
group /(cur_end|switch_elem|want_switch|want|take|gen_ready|u_addr_gen\.out_ready|gen_flush|u_addr_gen\.flush|gen_load|u_addr_gen\.load|stall_enter|credit_ok|rerun_go|need_addr|access_last|busy|busy_q|stall_q|addr_valid_q|cur_q|pause_zero_q|pause_left_q)/
# The address generator is unchanged, and one partition of it costs far less than one per bit
group /u_addr_gen\.(?!out_ready$|flush$|load$).*/

# k-induction cannot close the group, whose relation holds only from reset, so PDR decides what
# sat leaves open
[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
