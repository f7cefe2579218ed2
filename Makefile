BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := 4x4 8x8
VERILATOR_LINT := verilator --lint-only -Wall --top-module phk_fabric rtl/lint.vlt

.PHONY: all ci lint lint_wrappers lint8 elab elab8 test test8 coverage model formal mutants synth pnr gate_netlist gate clean

all: lint elab test

ci:
	bash .ci/run

# Verilator needs over half an hour and 9 GB for the whole 8x8 fabric, so lint checks the 8x8
# tile once, as the library that the 8x8 bench builds, and then the fabric around the wrapper
# Verilator writes for it. lint8 is the flat check, outside CI.
lint: lint_wrappers
	$(VERILATOR_LINT) -f rtl/fabric_4x4.f
	mkdir -p $(BUILD)/lint
	verilator -Wall --cc --lib-create phk_node --top-module phk_node rtl/lint.vlt \
	  -f rtl/fabric_8x8.f -Mdir $(BUILD)/lint/tile
	python3 dv/top8/tile_wrapper.py $(BUILD)/lint/tile/phk_node.sv rtl/fabric_8x8.f
	$(VERILATOR_LINT) -f dv/top8/fabric.f -GMESH_X=8 -GMESH_Y=8 $(BUILD)/lint/tile/phk_node.sv
	@set -e; for build in $(BUILDS); do \
	  echo "lint: slang $$build"; slang --quiet --top phk_fabric -f rtl/fabric_$$build.f; \
	done

# Each layout wrapper is also linted alone, over the file lists and parameters that
# syn/config.mk gives its block and without the checkers, so that a unit input the
# wrapper leaves undriven, or a unit output it drops, fails here and not in a layout.
WRAPPER_BLOCKS := $(patsubst syn/flat/phk_%_flat.sv,%,$(wildcard syn/flat/phk_*_flat.sv))
VERILATOR_WRAPPER_LINT = verilator --lint-only --quiet -Wall --top-module phk_$$(BLOCK)_flat \
  rtl/lint.vlt syn/flat/lint.vlt

lint_wrappers:
	@status=0; for block in $(WRAPPER_BLOCKS); do \
	  echo "lint: wrapper $$block"; \
	  $(MAKE) -s --no-print-directory -f syn/config.mk BLOCK=$$block \
	    --eval='lint_wrapper: ; @$(VERILATOR_WRAPPER_LINT) $$(LINT_PARAMS) $$(LINT_FILES)' \
	    lint_wrapper || status=1; \
	done; exit $$status

lint8:
	$(VERILATOR_LINT) -f rtl/fabric_8x8.f

# the 8x8 fabric repeats the 4x4 tile and takes over 25 minutes, so elab8 runs outside CI
elab:
	BUILD_NAME=4x4 OUT=$(BUILD)/elab bash syn/elab.sh rtl/fabric_4x4.f

elab8:
	BUILD_NAME=8x8 OUT=$(BUILD)/elab FLATTEN=0 bash syn/elab.sh rtl/fabric_8x8.f

# Every bench is built with coverage, so the test run also collects the coverage data. The
# 8x8 bench runs only smoke8 here, on two jobs beside the rest and without coverage, because
# the 4x4 run covers the same RTL. The last line is the tally of both runs.
test:
	@mkdir -p $(BUILD)/sim
	@bash -o pipefail -c 'status=0; \
	  python3 dv/run_tests.py --build $(BUILD)/sim --jobs 2 --bench top8 --test smoke8 \
	    >$(BUILD)/sim/tally8.txt 2>&1 & smoke8=$$!; \
	  python3 dv/run_tests.py --build $(BUILD)/sim --jobs $(JOBS) --skip top8 --timeout 1200 \
	    --coverage $(BUILD)/sim/coverage | tee $(BUILD)/sim/tally.txt || status=1; \
	  wait $$smoke8 || status=1; \
	  cat $(BUILD)/sim/tally8.txt | tee -a $(BUILD)/sim/tally.txt; \
	  awk "/^[0-9]+ passed, [0-9]+ failed\$$/ { p += \$$1; f += \$$3 } END { print p \" passed, \" f \" failed\" }" \
	    $(BUILD)/sim/tally.txt; \
	  exit $$status'

# the malformed-load verdict needs the fall and share summed over every pair of the six parts
test8:
	@bash -o pipefail -c 'status=0; \
	  python3 dv/run_tests.py --build $(BUILD)/sim --jobs $(JOBS) --bench top8 --timeout 3600 || status=1; \
	  python3 dv/top8/malformed_sum.py $(BUILD)/sim/top8/malformed_load8_part*.log || status=1; \
	  exit $$status'

coverage:
	@test -f $(BUILD)/sim/coverage/suite.txt || $(MAKE) test || true
	python3 dv/cover/report.py $(BUILD)/sim/coverage

model:
	bash model/run.sh $(BUILD)/model

formal:
	bash dv/formal/run.sh $(BUILD)/formal

# blocks laid out one at a time, and the modules that make up the 8x8 design
PNR_BLOCKS := egress_reader ack_router egress_desc tile_stats egress_writer egress_output \
  ingress admit egress_pages egress_landing csr egress_decide router_input router_alloc \
  router_crossbar router_output
SYNTH_BLOCKS := node fabric
NUM_CORES ?= 3

synth:
	for block in $(or $(BLOCK),$(SYNTH_BLOCKS)); do \
	  nice -n 10 sh syn/run.sh synth BLOCK=$$block NUM_CORES=$(NUM_CORES) || exit 1; \
	done

pnr:
	for block in $(or $(BLOCK),$(PNR_BLOCKS)); do \
	  nice -n 10 sh syn/run.sh pnr BLOCK=$$block NUM_CORES=$(NUM_CORES) || exit 1; \
	done

# gate level, outside CI: the 4x4 tile and fabric netlists, then the reset check of one tile in
# Icarus and the smoke test of the fabric in Verilator
gate_netlist gate: export WORK_HOME ?= $(abspath $(BUILD))/syn

gate_netlist:
	nice -n 10 sh syn/run.sh netlist BLOCK=node MESH=4 NUM_CORES=$(NUM_CORES)
	nice -n 10 sh syn/run.sh netlist BLOCK=fabric MESH=4 NUM_CORES=$(NUM_CORES)

gate:
	nice -n 10 sh dv/gate/run.sh $(BUILD)/gate $(NUM_CORES)

clean:
	rm -rf $(BUILD)

MUTANT_BENCHES ?=
MUTANT_PARALLEL ?= 4
MUTANT_JOBS ?= 2

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --tally $(BUILD)/sim/tally.txt \
	  --parallel $(MUTANT_PARALLEL) \
	  --jobs $(MUTANT_JOBS) $(foreach bench,$(MUTANT_BENCHES),--bench $(bench))
