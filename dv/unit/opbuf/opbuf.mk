OPBUF_UNIT_DIR ?= $(BUILD_DIR)/unit/opbuf
OPBUF_UNIT_SEEDS ?= 1 2 3
OPBUF_UNIT_SOURCES := rtl/mpim_pkg.sv rtl/mpim_ram_1rw.sv $(RAM_MODEL) \
	rtl/mpim_opbuf_arb.sv rtl/mpim_opbuf_fill_skid.sv rtl/mpim_opbuf_slot_map.sv \
	rtl/mpim_opbuf_slot_table.sv rtl/mpim_opbuf_bank.sv rtl/mpim_opbuf.sv \
	dv/sva/mpim_opbuf_checker.sv dv/sva/mpim_opbuf_bank_checker.sv \
	dv/sva/mpim_opbuf_slot_table_checker.sv dv/unit/opbuf/mpim_opbuf_tb.sv
# flop-backed banks, and banks on the 64x256 macro model
OPBUF_UNIT_CONFIG_flops := -GNumPorts=4 -GQueueDepth=8 -GSlotsPerBank=8 -GSlotReserve=2
OPBUF_UNIT_CONFIG_macro := -GNumPorts=8 -GQueueDepth=4 -GSlotsPerBank=32 -GSlotReserve=6 -GNumCycles=12000

.PHONY: test-opbuf

test-opbuf: $(addprefix test-opbuf-,flops macro)

test-opbuf-%:
	@mkdir -p $(OPBUF_UNIT_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps $(OPBUF_UNIT_CONFIG_$*) \
	  --top-module mpim_opbuf_tb -Mdir $(OPBUF_UNIT_DIR)/$* -j 2 $(OPBUF_UNIT_SOURCES) \
	  > $(OPBUF_UNIT_DIR)/build_$*.log 2>&1
	@for seed in $(OPBUF_UNIT_SEEDS); do \
	  $(OPBUF_UNIT_DIR)/$*/Vmpim_opbuf_tb +SEED=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $(OPBUF_UNIT_DIR)/run_$*_$$seed.log 2>&1; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(OPBUF_UNIT_DIR)/run_$*_$$seed.log \
	    | sed "s/^/opbuf $* seed $$seed: /"; \
	  grep -qE '^[0-9]+ passed, 0 failed$$' $(OPBUF_UNIT_DIR)/run_$*_$$seed.log || exit 1; \
	done
