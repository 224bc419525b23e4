`verilator_config
// Line and branch coverage of the testbench, the model and the memory models is never reported,
// and its counters slow the build and the runs of the coverage build
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/mem/*"
