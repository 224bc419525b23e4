amb_pnr_sp_adapter.sv
amb_pnr_macros.sv
amb_pnr_collar.sv
amb_pnr_hub.sv
amb_pnr_top.sv
amb_synth_collar.sv
