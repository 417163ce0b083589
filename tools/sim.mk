# =============================================================================
# sim.mk : testbench builds through the Poppy Verilator-compatible flow
# =============================================================================

POPPY    ?= poppy
SIM_BIN  := $(CURDIR)/tools/bin

.PHONY: sim-check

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
