../../../rtl/pkg/amb_pkg.sv
-F ../../../rtl/hub/sched.f
amb_sched_tb_collar.sv
tb_amb_scheduler.sv
