# Builds: 0 default, 1 minimum, 2 maximum shape, 3 spare sweep, 4 sixty-four collars
BUILDS ?= 0 1 2 3 4
BUILD ?= 0
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

.PHONY: all lint test elab mutants formal coverage model synth pnr clean

all: lint test elab

lint:
	BUILDS="$(BUILDS)" BUILD_DIR=$(BUILD_DIR) syn/lint.sh

elab:
	BUILDS="$(BUILDS)" BUILD_DIR=$(BUILD_DIR) syn/elab.sh

test:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/run_tests.sh

mutants:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/mutants/run_mutants.sh

synth:
	BUILD=$(BUILD) BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) syn/synth.sh

clean:
	rm -rf $(BUILD_DIR)
