-F engine.f
amb_addr_scramble.sv
amb_repair_steer.sv
amb_word_cam.sv
amb_collar_port.sv
amb_compare.sv
amb_fail_capture.sv
amb_collar.sv
