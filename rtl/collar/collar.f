-F engine.f
amb_addr_scramble.sv
amb_repair_steer.sv
amb_word_cam.sv
amb_repair_reg.sv
amb_ecc_enc.sv
amb_ecc_dec.sv
amb_scrub.sv
amb_transparent.sv
amb_collar_ecc.sv
amb_collar_port.sv
amb_ecc_report.sv
amb_compare.sv
amb_fail_capture.sv
amb_fail_count.sv
amb_bira_table.sv
amb_bira_alloc.sv
amb_bira_check.sv
amb_bira_rowcol.sv
amb_bira.sv
amb_collar.sv
