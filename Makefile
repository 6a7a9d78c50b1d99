BUILDS := full intmove
BUILD_DIR := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RAM_MODEL := dv/models/fakeram7_64x256.sv

.PHONY: all lint elab test test-full test-top test-quick mutants model model-pipe-scripts clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -f rtl/mpim_$*.f $(RAM_MODEL) --top-module mpim_$*
	$(SLANG) -q -f rtl/mpim_$*.f $(RAM_MODEL) --top mpim_$*

# every module at full size, then the flattened block at four ports for loops across units
ELAB_SMALL := -GNumPorts=4 -GQueueDepth=4

elab: $(addprefix elab-,$(BUILDS)) $(addprefix loops-,$(BUILDS))

elab-%:
	BUILD_DIR=$(BUILD_DIR) YOSYS=$(YOSYS) bash syn/elab.sh $*

loops-%:
	@mkdir -p $(BUILD_DIR)/elab
	sed -e 's|$$(FILELIST)|rtl/mpim_$*.f|' -e 's|$$(TOP)|mpim_$*|g' -e 's|$$(PARAMS)|$(ELAB_SMALL)|' \
	  syn/loops.ys > $(BUILD_DIR)/elab/$*_loops.ys
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*_loops.log -s $(BUILD_DIR)/elab/$*_loops.ys

# the four-port builds carry coverage, so the tests that run on them also
# measure it; the full-size builds stay fast
TEST_DIR := $(BUILD_DIR)/tests
COVERAGE_BUILDS := full4 intmove4
TEST_ENV = BUILD_DIR=$(TEST_DIR) COVERAGE="$(COVERAGE_BUILDS)"

# the ci tier of the test list, and one seed of each unit testbench
test:
	$(TEST_ENV) TIER=ci SEQ_UNIT_SEEDS=1 OPBUF_UNIT_SEEDS=1 FMA_UNIT_SEEDS=1 bash dv/run_all.sh

test-full:
	$(TEST_ENV) bash dv/run_all.sh

test-top:
	$(TEST_ENV) bash dv/run_tests.sh

# the tests of the four-port builds only
test-quick:
	@mkdir -p $(BUILD_DIR)
	grep -E '^[a-z_0-9]+ [0-9]+ (full4|intmove4)( |$$)' dv/tests/tests.txt > $(BUILD_DIR)/quick_tests.txt
	$(TEST_ENV) bash dv/run_tests.sh $(BUILD_DIR)/quick_tests.txt

# line, branch and cover-point coverage of the four-port tests, exclusions in
# dv/tb/mpim_coverage.vlt; coverage-report reads what the last test run left
.PHONY: coverage coverage-report

coverage:
	$(MAKE) --no-print-directory test-quick; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report && exit $$status

coverage-report:
	bash dv/coverage_report.sh $(TEST_DIR)/coverage

include dv/unit/sequencer/sequencer.mk
include dv/unit/opbuf/opbuf.mk
include dv/unit/fma/fma.mk

mutants:
	bash dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)

MURPHI_MODELS := mpim_order mpim_pipe
MURPHI_THREADS ?= 2

model: $(addprefix model-,$(MURPHI_MODELS))

model-%:
	@mkdir -p $(BUILD_DIR)/murphi
	rumur --threads $(MURPHI_THREADS) dv/murphi/$*.m -o $(BUILD_DIR)/murphi/$*.c
	cc -O2 -mcx16 -o $(BUILD_DIR)/murphi/$* $(BUILD_DIR)/murphi/$*.c -lpthread
	timeout 300 $(BUILD_DIR)/murphi/$* > $(BUILD_DIR)/murphi/$*.out; status=$$?; tail -4 $(BUILD_DIR)/murphi/$*.out; \
	  grep -q "No error found" $(BUILD_DIR)/murphi/$*.out && [ $$status -eq 0 ]

# scripted pipeline runs: script, constants changed from the built rules, and
# the error that the changed rules must give; with the built rules the same
# script must end with no error trace, and rumur counts each cover that the
# script cannot reach as an error
PIPE_SCRIPTS := 1:ProducerRule=0:copy_writes_a_wrong_version \
  2:RefuseRule=0:use_count_matches_the_holders \
  3:CapRule=0,FreshOrder=1,FreshRule=0:engine_stuck \
  4:ReadyRule=0:lanes_read_a_wrong_A_version \
  5:RefuseBank=0:use_count_matches_the_holders \
  6:CapBank=0:engine_stuck \
  7:UseRule=0:use_count_matches_the_holders \
  7:FlushRule=0:use_count_matches_the_holders

model-pipe-scripts:
	@mkdir -p $(BUILD_DIR)/murphi
	@set -e; for run in $(PIPE_SCRIPTS); do \
	  script=$${run%%:*}; rest=$${run#*:}; changes=$${rest%%:*}; expect=$$(echo $${rest#*:} | tr _ ' '); \
	  for rules in built changed; do \
	    name=$(BUILD_DIR)/murphi/mpim_pipe_s$${script}_$$(echo $$changes | tr -dc 'A-Za-z0-9')_$$rules; \
	    sed -E "s/^  Script: .*/  Script: $$script;/" dv/murphi/mpim_pipe.m > $$name.m; \
	    if [ $$rules = changed ]; then \
	      for change in $$(echo $$changes | tr , ' '); do \
	        sed -i -E "s/^  $${change%%=*}: .*/  $${change%%=*}: $${change#*=};/" $$name.m; \
	      done; \
	    fi; \
	    rumur --threads $(MURPHI_THREADS) $$name.m -o $$name.c >/dev/null; \
	    cc -O2 -mcx16 -o $$name $$name.c -lpthread; \
	    timeout 300 $$name > $$name.out || true; \
	    trace=$$(grep -A2 "error trace for" $$name.out | sed -n 3p | sed 's/^[[:space:]]*//'); \
	    echo "script $$script ($$changes), $$rules rules: $${trace:-no error trace}"; \
	    if [ $$rules = built ]; then \
	      errors=$$(sed -n 's/^[[:space:]]*\([0-9]*\) error(s) found.*/\1/p' $$name.out); \
	      grep -q "State Space Explored" $$name.out && [ -z "$$trace" ] \
	        && [ "$${errors:-0}" -eq "$$(grep -c 'not hit' $$name.out)" ]; \
	    else echo "$$trace" | grep -q "$$expect"; fi; \
	  done; \
	done

MODEL_SOURCES := dv/model/mpim_model.c dv/model/mpim_model_image.c dv/model/mpim_model_lanes.c
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

.PHONY: test-model

test-model:
	@mkdir -p $(BUILD_DIR)/model
	cc -O2 -Wall -Wextra -std=c99 -I$(VERILATOR_ROOT_DIR)/include/vltstd $(MODEL_SOURCES) \
	  dv/model/mpim_model_selftest.c -lm -o $(BUILD_DIR)/model/mpim_model_selftest
	$(BUILD_DIR)/model/mpim_model_selftest

# synthesis and timing at the slow corner, unit by unit, then both builds from
# the unit timing models; needs FLOW_HOME (the OpenROAD flow) and runs outside CI
SYNTH_UNITS := mpim_vault_port mpim_sequencer mpim_regs mpim_writeback mpim_host_port
SYNTH_FETCH_PARTS := mpim_fetch_walker
SYNTH_LANES_PARTS := mpim_lanes_fma
SYNTH_OPBUF_PARTS := mpim_opbuf_bank
SYNTH_SHARED := mpim_vault_port mpim_writeback mpim_host_port $(SYNTH_FETCH_PARTS) mpim_fetch \
  $(SYNTH_OPBUF_PARTS) mpim_opbuf
SYNTH_ALL := $(SYNTH_UNITS) $(SYNTH_FETCH_PARTS) mpim_fetch $(SYNTH_LANES_PARTS) mpim_lanes \
  $(SYNTH_OPBUF_PARTS) mpim_opbuf
# units that take FpEnable, built again for the integer-and-move block
SYNTH_INTMOVE := mpim_sequencer mpim_regs mpim_lanes

.PHONY: synth synth-mpim_full synth-mpim_intmove

synth: synth-mpim_full synth-mpim_intmove

synth-mpim_full: $(addprefix synth-,$(SYNTH_ALL))
	MPIM_UNITS="$(SYNTH_ALL)" bash syn/run.sh mpim_full

synth-mpim_intmove: $(addprefix synth-,$(SYNTH_SHARED)) $(addprefix synth-intmove-,$(SYNTH_INTMOVE))
	MPIM_UNITS="$(SYNTH_SHARED) $(addprefix intmove/,$(SYNTH_INTMOVE))" \
	  bash syn/run.sh mpim_intmove

synth-intmove-%:
	MPIM_VARIANT=intmove MPIM_PARAMS="FpEnable=0" bash syn/run.sh $*

synth-mpim_lanes: $(addprefix synth-,$(SYNTH_LANES_PARTS))
	MPIM_UNITS="$(SYNTH_LANES_PARTS)" bash syn/run.sh mpim_lanes

synth-mpim_fetch: $(addprefix synth-,$(SYNTH_FETCH_PARTS))
	MPIM_UNITS="$(SYNTH_FETCH_PARTS)" bash syn/run.sh mpim_fetch

synth-mpim_opbuf: $(addprefix synth-,$(SYNTH_OPBUF_PARTS))
	MPIM_UNITS="$(SYNTH_OPBUF_PARTS)" bash syn/run.sh mpim_opbuf

synth-%:
	bash syn/run.sh $*

include dv/formal/formal.mk
include syn/pnr.mk
