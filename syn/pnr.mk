# layout of one unit with the OpenROAD flow, outside CI:
# make pnr UNIT=mpim_fetch_walker [PARAMS="NumPorts=4 QueueDepth=4"]
PNR_JOBS ?= 2
PNR_EMPTY :=
PNR_SPACE := $(PNR_EMPTY) $(PNR_EMPTY)
PNR_VARIANT := $(if $(strip $(PARAMS)),$(subst =,,$(subst $(PNR_SPACE),_,$(strip $(PARAMS)))),base)
PNR_WORK := $(CURDIR)/$(BUILD_DIR)/pnr/$(UNIT)
PNR_LOG_DIR := $(PNR_WORK)/logs/asap7/$(UNIT)/$(PNR_VARIANT)
PNR_SIGNOFF := $(PNR_WORK)/reports/asap7/$(UNIT)/$(PNR_VARIANT)/mpim_signoff.txt
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) FLOW_VARIANT=$(PNR_VARIANT) \
  NUM_CORES=$(PNR_JOBS) MPIM_ROOT=$(CURDIR) MPIM_UNIT=$(UNIT) \
  MPIM_TOP_PARAMS="$(subst =, ,$(PARAMS))"

.PHONY: pnr pnr-check pnr-args

pnr-args:
	@test -n "$(UNIT)" || { echo "usage: make pnr UNIT=<module> [PARAMS=\"Name=value ...\"]"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }

pnr: pnr-args
	@mkdir -p $(PNR_LOG_DIR)
	$(PNR_FLOW) finish > $(PNR_LOG_DIR)/flow.log 2>&1
	$(MAKE) --no-print-directory pnr-check UNIT=$(UNIT) PARAMS="$(PARAMS)"

# slack per corner and unrouted nets from the final database, then the
# limits; the flow's run target passes on an openroad error, so the report
# of an earlier run is removed first
pnr-check: pnr-args
	rm -f $(PNR_SIGNOFF)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=mpim_signoff > /dev/null
	bash syn/pnr_check.sh $(PNR_WORK) $(UNIT) $(PNR_VARIANT)

# gate-level check of the integer-and-move block at the formal size: one
# top-level test in verilator, and reset from x in icarus with the cell models
GATE_PARAMS := NumPorts=4 QueueDepth=4

.PHONY: synth-gate pnr-gate

synth-gate:
	MPIM_VARIANT=gate4 MPIM_PARAMS="$(GATE_PARAMS)" MPIM_ABC_FAST=1 \
	  bash syn/run.sh mpim_intmove rtl/mpim_intmove.f

pnr-gate: synth-gate
	bash syn/gate_check.sh $(GATE_TEST)
