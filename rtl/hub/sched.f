amb_prog_store.sv
amb_march_seq.sv
amb_scheduler.sv
