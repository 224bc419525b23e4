amb_ram_1r1w.sv
amb_skid.sv
amb_link.sv
