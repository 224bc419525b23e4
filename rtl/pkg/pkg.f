amb_ecc_pkg.sv
amb_pkg.sv
