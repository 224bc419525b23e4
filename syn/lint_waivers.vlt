`verilator_config

// The package constants also serve the testbench and the C register header, so a build uses only some.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/amb_pkg.sv"

// The history of a multi-cycle assertion is kept in flops that the linter resets synchronously from
// the disable iff term, and it reports them against the asynchronous reset of the flops of the design.
lint_off -rule SYNCASYNCNET -file "*.sv" -match "*rst_n*"
