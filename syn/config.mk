# unit, parameters and sources come from syn/pnr.mk
export PLATFORM = asap7
export DESIGN_NAME = $(MPIM_UNIT)
export DESIGN_NICKNAME = $(MPIM_UNIT)
export VERILOG_FILES = $(addprefix $(MPIM_ROOT)/,$(shell cat $(MPIM_ROOT)/rtl/mpim_full.f))
export VERILOG_TOP_PARAMS = $(MPIM_TOP_PARAMS)
export SDC_FILE = $(MPIM_ROOT)/syn/mpim.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# full adders are left to abc, as in the synthesis runs
export ADDER_MAP_FILE =

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the register block's region table puts more pins on its edge than its
# cells leave room for at 45%
ifeq ($(MPIM_UNIT),mpim_regs)
export CORE_UTILIZATION ?= 25
endif
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT = 100

# hold repair without the flow's cap on buffers, and with a margin because
# the routed parasitics take up to about 23 ps of hold slack after the repair
export SKIP_CTS_REPAIR_TIMING = 1
export HOLD_SLACK_MARGIN = 30
export POST_CTS_TCL = $(MPIM_ROOT)/syn/pnr_cts.tcl

# the per-stage reports take longer than the stages on a loaded machine, and
# the figures that count come from syn/pnr_report.tcl on the routed design
export SKIP_REPORT_METRICS = 1
