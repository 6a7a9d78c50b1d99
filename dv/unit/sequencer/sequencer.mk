SEQ_UNIT_DIR ?= $(BUILD_DIR)/unit/sequencer
SEQ_UNIT_SEEDS ?= 1 2 3
SEQ_UNIT_SOURCES := rtl/mpim_pkg.sv rtl/mpim_seq_accept.sv rtl/mpim_seq_record.sv rtl/mpim_seq_overlap.sv \
	rtl/mpim_seq_drain.sv rtl/mpim_seq_release.sv rtl/mpim_sequencer.sv \
	dv/sva/mpim_sequencer_checker.sv dv/unit/sequencer/tb_mpim_sequencer.sv
SEQ_UNIT_CONFIG_full :=
SEQ_UNIT_CONFIG_intmove := -GFpEnable=0
SEQ_UNIT_CONFIG_small := -GQueueDepth=4 -GNumPorts=4

.PHONY: test-sequencer

test-sequencer: $(addprefix test-sequencer-,full intmove small)

test-sequencer-%:
	@mkdir -p $(SEQ_UNIT_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps $(SEQ_UNIT_CONFIG_$*) \
	  --top-module tb_mpim_sequencer -Mdir $(SEQ_UNIT_DIR)/$* -j 2 $(SEQ_UNIT_SOURCES) \
	  > $(SEQ_UNIT_DIR)/build_$*.log 2>&1
	@for seed in $(SEQ_UNIT_SEEDS); do \
	  $(SEQ_UNIT_DIR)/$*/Vtb_mpim_sequencer +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $(SEQ_UNIT_DIR)/run_$*_$$seed.log 2>&1; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(SEQ_UNIT_DIR)/run_$*_$$seed.log \
	    | sed "s/^/sequencer $* seed $$seed: /"; \
	  grep -qE '^[0-9]+ passed, 0 failed$$' $(SEQ_UNIT_DIR)/run_$*_$$seed.log || exit 1; \
	done
