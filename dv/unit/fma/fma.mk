FMA_UNIT_DIR ?= $(BUILD_DIR)/unit/fma
FMA_UNIT_SEEDS ?= 1 2
FMA_UNIT_OPS ?= 1000000
FMA_UNIT_SOURCES := rtl/mpim_pkg.sv rtl/mpim_fma_mul.sv rtl/mpim_fma_round.sv rtl/mpim_fma_path.sv \
	rtl/mpim_lanes_fma.sv dv/sva/mpim_lanes_fma_checker.sv dv/unit/fma/tb_mpim_lanes_fma.sv \
	dv/unit/fma/mpim_fma_ref.c

.PHONY: test-fma

# the reference must not contract or reorder floating-point operations
test-fma:
	@mkdir -p $(FMA_UNIT_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -CFLAGS "-O2 -ffp-contract=off -frounding-math" \
	  -LDFLAGS -lm --top-module tb_mpim_lanes_fma -Mdir $(FMA_UNIT_DIR) -o Vtb -j 2 \
	  $(FMA_UNIT_SOURCES) > $(FMA_UNIT_DIR)/build.log 2>&1
	@for seed in $(FMA_UNIT_SEEDS); do \
	  $(FMA_UNIT_DIR)/Vtb +SEED=$$seed +OPS=$(FMA_UNIT_OPS) +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $(FMA_UNIT_DIR)/run_$$seed.log 2>&1; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(FMA_UNIT_DIR)/run_$$seed.log \
	    | sed "s/^/fma seed $$seed: /"; \
	  grep -qE '^[0-9]+ passed, 0 failed$$' $(FMA_UNIT_DIR)/run_$$seed.log || exit 1; \
	done
