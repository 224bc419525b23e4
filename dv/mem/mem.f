amb_sram_model.sv
amb_fuse_model.sv
