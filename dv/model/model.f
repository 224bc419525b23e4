+incdir+.
amb_model_pkg.sv
