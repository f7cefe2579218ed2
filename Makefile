BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := 4x4 8x8
VERILATOR_LINT := verilator --lint-only -Wall --top-module phk_fabric rtl/lint.vlt

.PHONY: all ci lint lint8 elab elab8 test test8 coverage model formal mutants synth pnr clean

all: lint elab test

ci:
	bash .ci/run

# Verilator needs over half an hour and 9 GB for the whole 8x8 fabric, and still over eight
# minutes with the tile as a hierarchical block, so lint takes the 8x8 build through its tile,
# whose node number is an input, and lint8 checks the whole 8x8 fabric outside CI
lint:
	$(VERILATOR_LINT) -f rtl/fabric_4x4.f
	verilator --lint-only -Wall --top-module phk_node rtl/lint.vlt -f rtl/fabric_8x8.f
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
# every bench is built with coverage, so the test run also collects the coverage data
test:
	python3 dv/run_tests.py --build $(BUILD)/sim --jobs $(JOBS) --skip top8 --coverage $(BUILD)/sim/coverage

test8:
	python3 dv/run_tests.py --build $(BUILD)/sim --jobs $(JOBS) --bench top8

coverage:
	@test -f $(BUILD)/sim/coverage/suite.txt || $(MAKE) test || true
	python3 dv/cover/report.py $(BUILD)/sim/coverage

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
