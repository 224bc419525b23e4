# Builds: 0 default, 1 minimum, 2 maximum shape, 3 spare sweep, 4 sixty-four collars, 5 layout, 6 ECC sweep
BUILDS ?= 0 1 2 3 4 5 6
BUILD ?= 0
BUILD_DIR ?= build
JOBS ?= $(shell nproc)
REUSE ?= 0

.PHONY: all lint test regress elab mutants formal coverage synth pnr gates clean

all: lint test elab

lint:
	BUILDS="$(BUILDS)" BUILD_DIR=$(BUILD_DIR) syn/lint.sh

elab:
	BUILDS="$(BUILDS)" BUILD_DIR=$(BUILD_DIR) syn/elab.sh

test:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/run_tests.sh

# Runs outside CI that repeat a case of make test on another build or configuration (the
# "regress" lines of the test lists and the regress entries of dv/run_tests.sh)
regress:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) SUITE=regress dv/run_tests.sh

mutants:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/mutants/run_mutants.sh

# SYNTH_UNIT=hub synthesizes and times the hub of build BUILD alone
synth:
	BUILD=$(BUILD) SYNTH_UNIT=$(SYNTH_UNIT) BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) syn/synth.sh

formal:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/formal/run.sh

# REUSE=1 takes the coverage data of the last make test in BUILD_DIR instead of running build 0 again
coverage:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) REUSE=$(REUSE) dv/coverage/run.sh

# Layout build, unit by unit (PNR_UNITS, default collar0 collar1 collar2 collar3 hub)
pnr:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) syn/pnr.sh

# Layout build netlist: one top-level test in Verilator and the reset from X in Icarus
gates:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) syn/gates.sh

clean:
	rm -rf $(BUILD_DIR)
