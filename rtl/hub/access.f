../common/amb_sync.sv
../common/amb_rst_sync.sv
amb_sib.sv
amb_tap_network.sv
amb_tap.sv
amb_tap_bridge.sv
amb_status.sv
amb_apb_pkg.sv
amb_apb_access.sv
amb_apb_command.sv
amb_apb_read.sv
amb_apb_regs.sv
