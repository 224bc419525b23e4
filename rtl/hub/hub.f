amb_fail_fifo.sv
amb_online.sv
amb_crc32.sv
amb_fuse_ctrl.sv
amb_fuse_load.sv
amb_fuse_program.sv
amb_repair_ctrl.sv
amb_hub.sv
