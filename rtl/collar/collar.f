amb_addr_scramble.sv
