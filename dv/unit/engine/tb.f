amb_engine_harness.sv
amb_engine_tb.sv
