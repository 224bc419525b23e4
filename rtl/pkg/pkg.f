amb_pkg.sv
