# =============================================================================
# tools.mk : recipes that call the team's synthesis, layout, simulator and equivalence tools
# =============================================================================

GATESYN  ?= gatesyn
LAYPNR   ?= laypnr
POPPY    ?= poppy
EQCHECK  ?= eqcheck
THREADS  ?= $(shell nproc)

ASAP7_DIR   = $(FLOW_HOME)/platforms/asap7
ASAP7_WC    = $(foreach f,AO INVBUF OA SIMPLE SEQ,$(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$(f)_RVT_SS_nldm_2*.lib*)
ASAP7_MACRO = $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram7_64x256.lib $(ASAP7_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(ASAP7_DIR)/lib/NLDM/fakeregfile_64x64.lib)
DONT_USE    = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: elab synth pnr tools-check

tools-check:
	@for t in $(GATESYN) verilator slang; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# -----------------------------------------------------------------------------
# Elaboration check of every shipped build: no latch, loop, undriven or
# multiply driven net
# -----------------------------------------------------------------------------
elab: tools-check
	@set -e; mkdir -p $(BUILD_DIR)/elab; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all --threads $(THREADS) \
	    --ours rtl/sim/fakeram7_64x256.sv --ours rtl/sim/fakeram7_256x256.sv \
	    --ours rtl/sim/fakeregfile_64x64.sv \
	    -F rtl/asb_$$b.f > $(BUILD_DIR)/elab/$$b.log 2>&1 || { cat $(BUILD_DIR)/elab/$$b.log; exit 1; }; \
	  tail -n 3 $(BUILD_DIR)/elab/$$b.log; \
	done

# -----------------------------------------------------------------------------
# Full-size synthesis at the slow corner
# -----------------------------------------------------------------------------
synth: tools-check
	mkdir -p $(BUILD_DIR)/synth
	$(GATESYN) --top $(TOP) $(foreach l,$(ASAP7_WC) $(ASAP7_MACRO),--lib $(l)) \
	  --threads $(THREADS) $(foreach d,$(DONT_USE),--dont-use '$(d)') --same-polarity \
	  --sdc syn/asb_top.sdc -o $(BUILD_DIR)/synth/$(TOP).v -F rtl/asb_default.f \
	  > $(BUILD_DIR)/synth/synth.log 2>&1 || { tail -n 40 $(BUILD_DIR)/synth/synth.log; exit 1; }
	tail -n 20 $(BUILD_DIR)/synth/synth.log

# -----------------------------------------------------------------------------
# Layout, unit by unit, at reduced sizes
# -----------------------------------------------------------------------------
PNR_UNITS ?= asb_demap asb_bch_pool

pnr: tools-check
	@set -e; for u in $(PNR_UNITS); do \
	  d=$(BUILD_DIR)/pnr/$$u; mkdir -p $$d; \
	  $(GATESYN) --top $$u $(foreach l,$(ASAP7_WC) $(ASAP7_MACRO),--lib $(l)) \
	    --threads $(THREADS) $(foreach d,$(DONT_USE),--dont-use '$(d)') --same-polarity \
	    --sdc syn/asb_unit.sdc -o $$d/netlist.v -f syn/pnr/$$u.f > $$d/synth.log 2>&1; \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	    DESIGN_NAME=$$u SYNTH_NETLIST_FILES=$(CURDIR)/$$d/netlist.v NUM_CORES=$(THREADS) \
	    OPENROAD_EXE=$$(command -v $(LAYPNR)) WORK_HOME=$(CURDIR)/$$d > $$d/flow.log 2>&1 \
	    || { tail -n 40 $$d/flow.log; exit 1; }; \
	done
