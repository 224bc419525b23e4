amb_prog_store.sv
amb_march_seq.sv
amb_sched_groups.sv
amb_sched_start.sv
amb_scheduler.sv
