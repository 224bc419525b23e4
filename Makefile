# Builds: 0 default, 1 minimum, 2 maximum shape, 3 spare sweep, 4 sixty-four collars
BUILDS ?= 0 1 2 3 4
BUILD ?= 0
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

.PHONY: all lint test elab mutants formal coverage synth pnr clean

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

formal:
	BUILD_DIR=$(BUILD_DIR) dv/formal/run.sh

coverage:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/coverage/run.sh

# Not set up yet: this target fails rather than pass without running anything.
pnr:
	@echo "make $@: not set up in this release (see dv/known_issues.txt)"; exit 1

clean:
	rm -rf $(BUILD_DIR)
