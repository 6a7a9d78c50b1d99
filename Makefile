BUILDS := full intmove
BUILD_DIR := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RAM_MODEL := dv/models/fakeram7_64x256.sv

.PHONY: all lint elab test test-top mutants model clean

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
