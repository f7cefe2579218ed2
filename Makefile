BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := 4x4 8x8
VERILATOR_LINT := verilator --lint-only -Wall --top-module phk_fabric rtl/lint.vlt

.PHONY: all ci lint lint8 elab elab8 test test8 model formal mutants synth pnr clean

all: lint elab test

ci: lint elab test

# verilator takes over half an hour on the 8x8 fabric, so lint8 runs outside CI
lint:
	$(VERILATOR_LINT) -f rtl/fabric_4x4.f
	@set -e; for build in $(BUILDS); do \
	  echo "lint: slang $$build"; slang --quiet --top phk_fabric -f rtl/fabric_$$build.f; \
	done

lint8:
	$(VERILATOR_LINT) -f rtl/fabric_8x8.f

# the 8x8 fabric repeats the 4x4 tile and takes over 25 minutes, so elab8 runs outside CI
elab:
	BUILD_NAME=4x4 OUT=$(BUILD)/elab bash syn/elab.sh rtl/fabric_4x4.f

elab8:
	BUILD_NAME=8x8 OUT=$(BUILD)/elab FLATTEN=0 bash syn/elab.sh rtl/fabric_8x8.f

# the 8x8 top-level bench takes too long to build for every landing
test:
	python3 dv/run_tests.py --build $(BUILD)/sim --jobs $(JOBS) --skip top8

test8:
	python3 dv/run_tests.py --build $(BUILD)/sim --jobs $(JOBS) --bench top8

model:
	bash model/run.sh $(BUILD)/model

formal:
	bash dv/formal/run.sh $(BUILD)/formal

BLOCK ?= router

synth:
	bash syn/run.sh synth BLOCK=$(BLOCK)

pnr:
	bash syn/run.sh pnr BLOCK=$(BLOCK)

clean:
	rm -rf $(BUILD)

MUTANT_BENCHES ?=
MUTANT_PARALLEL ?= 4
MUTANT_JOBS ?= 2

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --parallel $(MUTANT_PARALLEL) \
	  --jobs $(MUTANT_JOBS) $(foreach bench,$(MUTANT_BENCHES),--bench $(bench))
