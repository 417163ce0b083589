# =============================================================================
# sim.mk : testbench builds through the Poppy Verilator-compatible flow
# =============================================================================

POPPY    ?= poppy
SIM_BIN  := $(CURDIR)/tools/bin

.PHONY: sim-check csr-x

# -----------------------------------------------------------------------------
# Simulation recipes only: tools/bin/verilator hands the cocotb builds to
# poppy verilate. Lint and coverage keep the real Verilator.
# -----------------------------------------------------------------------------
test test-long mutants: export PATH := $(SIM_BIN):$(PATH)
test test-long mutants: export POPPY := $(POPPY)
test test-long mutants: sim-check

sim-check:
	@command -v $(POPPY) >/dev/null || { echo "missing tool: $(POPPY)"; exit 1; }
	@test -x $(SIM_BIN)/verilator || { echo "missing wrapper: tools/bin/verilator"; exit 1; }

# -----------------------------------------------------------------------------
# Register crossing from a four-state start: every flop begins at X, and the
# testbench checks that each domain leaves reset with its outputs known. An
# $error exits 1, and a run without the closing line fails too.
# -----------------------------------------------------------------------------
CSR_X_TB     := dv/unit/csr/tb_csr_x.f
CSR_X_BUILDS := full single
CSR_X_full   :=
CSR_X_single := -GNUM_CH=1 -GCHASE_EN=0 -GSCHED_EN=0 -GHIST_EN=0 -GPCLK_NS=1.9

test: csr-x

csr-x: sim-check
	@mkdir -p $(BUILD_DIR)/csr_x
	@$(foreach b,$(CSR_X_BUILDS),\
	  $(POPPY) sim -F $(CSR_X_TB) --top tb_csr_x --seed 1 $(CSR_X_$(b)) > $(BUILD_DIR)/csr_x/$(b).log 2>&1 \
	    || { cat $(BUILD_DIR)/csr_x/$(b).log; echo "csr-x $(b): FAILED"; exit 1; }; \
	  grep -q '^tb_csr_x: crossing known out of reset' $(BUILD_DIR)/csr_x/$(b).log \
	    || { cat $(BUILD_DIR)/csr_x/$(b).log; echo "csr-x $(b): no result line"; exit 1; }; \
	  echo "csr-x $(b): passed";)
