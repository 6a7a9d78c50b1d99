BUILDS := full intmove
BUILD_DIR := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RAM_MODEL := dv/models/fakeram7_64x256.sv

.PHONY: all lint elab test test-top test-quick mutants model clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -f rtl/mpim_$*.f $(RAM_MODEL) --top-module mpim_$*
	$(SLANG) -q -f rtl/mpim_$*.f $(RAM_MODEL) --top mpim_$*

# every module at full size, then the flattened block at four ports for loops across units
ELAB_SMALL := -GNumPorts=4 -GQueueDepth=4

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	sed -e 's|$$(FILELIST)|rtl/mpim_$*.f|' -e 's|$$(TOP)|mpim_$*|g' -e 's|$$(PARAMS)||' \
	  syn/elab.ys > $(BUILD_DIR)/elab/$*.ys
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -s $(BUILD_DIR)/elab/$*.ys
	sed -e 's|$$(FILELIST)|rtl/mpim_$*.f|' -e 's|$$(TOP)|mpim_$*|g' -e 's|$$(PARAMS)|$(ELAB_SMALL)|' \
	  syn/loops.ys > $(BUILD_DIR)/elab/$*_loops.ys
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*_loops.log -s $(BUILD_DIR)/elab/$*_loops.ys

test:
	bash dv/run_all.sh

test-top:
	bash dv/run_tests.sh

# the tests of the four-port builds only
test-quick:
	@mkdir -p $(BUILD_DIR)
	grep -E '^[a-z_0-9]+ [0-9]+ (full4|intmove4)( |$$)' dv/tests/tests.txt > $(BUILD_DIR)/quick_tests.txt
	bash dv/run_tests.sh $(BUILD_DIR)/quick_tests.txt

# line and branch coverage of the RTL over a top-level test list, exclusions in dv/tb/mpim_coverage.vlt
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_LIST ?= dv/tests/tests.txt

.PHONY: coverage

coverage:
	rm -rf $(COVERAGE_DIR)/coverage
	COVERAGE=1 BUILD_DIR=$(COVERAGE_DIR) bash dv/run_tests.sh $(COVERAGE_LIST); status=$$?; \
	  verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/coverage/*.dat && \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	    $(COVERAGE_DIR)/coverage/*.dat | grep -E '^ +(line|branch) +:' && exit $$status

include dv/unit/sequencer/sequencer.mk
include dv/unit/opbuf/opbuf.mk
include dv/unit/fma/fma.mk

mutants:
	bash dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)

MURPHI_MODELS := mpim_order mpim_pipe

model: $(addprefix model-,$(MURPHI_MODELS))

model-%:
	@mkdir -p $(BUILD_DIR)/murphi
	rumur dv/murphi/$*.m -o $(BUILD_DIR)/murphi/$*.c
	cc -O2 -mcx16 -o $(BUILD_DIR)/murphi/$* $(BUILD_DIR)/murphi/$*.c -lpthread
	timeout 300 $(BUILD_DIR)/murphi/$* > $(BUILD_DIR)/murphi/$*.out; status=$$?; tail -4 $(BUILD_DIR)/murphi/$*.out; \
	  grep -q "No error found" $(BUILD_DIR)/murphi/$*.out && [ $$status -eq 0 ]

MODEL_SOURCES := dv/model/mpim_model.c dv/model/mpim_model_image.c dv/model/mpim_model_lanes.c
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

.PHONY: test-model

test-model:
	@mkdir -p $(BUILD_DIR)/model
	cc -O2 -Wall -Wextra -std=c99 -I$(VERILATOR_ROOT_DIR)/include/vltstd $(MODEL_SOURCES) \
	  dv/model/mpim_model_selftest.c -lm -o $(BUILD_DIR)/model/mpim_model_selftest
	$(BUILD_DIR)/model/mpim_model_selftest

# synthesis and timing at the slow corner, unit by unit, then the block from
# the unit models; needs FLOW_HOME (the OpenROAD flow) and runs outside CI
SYNTH_UNITS := mpim_vault_port mpim_sequencer mpim_regs mpim_fetch mpim_writeback mpim_host_port
SYNTH_LANES_PARTS := mpim_lanes_fma
SYNTH_OPBUF_PARTS := mpim_opbuf_bank
SYNTH_ALL := $(SYNTH_UNITS) $(SYNTH_LANES_PARTS) mpim_lanes $(SYNTH_OPBUF_PARTS) mpim_opbuf

.PHONY: synth

synth: $(addprefix synth-,$(SYNTH_ALL))
	MPIM_UNITS="$(SYNTH_ALL)" bash syn/run.sh mpim_full

synth-mpim_lanes: $(addprefix synth-,$(SYNTH_LANES_PARTS))
	MPIM_UNITS="$(SYNTH_LANES_PARTS)" bash syn/run.sh mpim_lanes

synth-mpim_opbuf: $(addprefix synth-,$(SYNTH_OPBUF_PARTS))
	MPIM_UNITS="$(SYNTH_OPBUF_PARTS)" bash syn/run.sh mpim_opbuf

synth-%:
	bash syn/run.sh $*

include dv/formal/formal.mk
