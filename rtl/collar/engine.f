amb_addr_gen.sv
amb_data_gen.sv
amb_collar_engine.sv
