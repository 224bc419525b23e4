amb_fail_fifo.sv
amb_hub.sv
