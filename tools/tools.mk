# =============================================================================
# tools.mk : recipes that call the team's synthesis, layout, simulator and equivalence tools
# =============================================================================

GATESYN  ?= gatesyn
LAYPNR   ?= laypnr
POPPY    ?= poppy
EQCHECK  ?= eqcheck
THREADS  ?= $(shell nproc)
comma    := ,

ASAP7_DIR   = $(FLOW_HOME)/platforms/asap7
ASAP7_WC    = $(foreach f,AO INVBUF OA SIMPLE SEQ,$(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$(f)_RVT_SS_nldm_2*.lib*)
ASAP7_MACRO = $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram7_64x256.lib $(ASAP7_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(ASAP7_DIR)/lib/NLDM/fakeregfile_64x64.lib)
DONT_USE    = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: elab synth pnr equiv tools-check layout-check

tools-check:
	@for t in $(GATESYN) verilator slang; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

layout-check: tools-check
	@for t in $(LAYPNR) $(EQCHECK); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
	@test -f "$(FLOW_HOME)/Makefile" || { echo "missing flow: FLOW_HOME is not set to the flow scripts"; exit 1; }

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
PNR_BASE   = results/asap7/$$u/base
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$$u \
               SYNTH_NETLIST_FILES=$(CURDIR)/$$d/netlist.v NUM_CORES=$(THREADS) \
               OPENROAD_EXE=$$(command -v $(LAYPNR)) WORK_HOME=$(CURDIR)/$$d

pnr: layout-check
	@set -e; for u in $(PNR_UNITS); do \
	  rc=; d=$(BUILD_DIR)/pnr/$$u; rm -rf $$d; mkdir -p $$d; start=$$(date +%s); \
	  echo "pnr $$u: synthesis"; \
	  $(GATESYN) --top $$u $(foreach l,$(ASAP7_WC) $(ASAP7_MACRO),--lib $(l)) \
	    --threads $(THREADS) $(foreach d,$(DONT_USE),--dont-use '$(d)') --same-polarity \
	    --sdc syn/asb_unit.sdc --stages $$d/stages -o $$d/netlist.v -f syn/pnr/$$u.f \
	    > $$d/synth.log 2>&1 || { tail -n 40 $$d/synth.log; exit 1; }; \
	  grep -h 'FLOW-040' $$d/synth.log || true; \
	  echo "pnr $$u: layout"; \
	  $(PNR_FLOW) > $$d/flow.log 2>&1 || { tail -n 40 $$d/flow.log; exit 1; }; \
	  $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff run \
	    > $$d/signoff.log 2>&1 || rc=$$?; \
	  sed -n '/^corner /,$$p' $$d/signoff.log | grep -v '^\[WARNING'; \
	  echo "pnr $$u: $$(( $$(date +%s) - start )) s on $(THREADS) threads"; \
	  [ -z "$$rc" ] || { tail -n 20 $$d/signoff.log; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Equivalence of each routed netlist with its RTL
# -----------------------------------------------------------------------------
# The checker refuses inputs in its working folder, so they go one folder
# below it. Synthesis merges constant and duplicate registers, so registers
# are compared free, in mode replace, not paired one to one.
EQ_BUDGET ?= 3600
EQ_LIBS    = $(wildcard $(ASAP7_WC)) $(ASAP7_MACRO)

equiv: layout-check
	@set -e; for u in $(PNR_UNITS); do \
	  rc=; d=$(BUILD_DIR)/pnr/$$u; e=$$d/eqcheck; net=$$d/$(PNR_BASE)/6_final.v; \
	  test -f $$net || { echo "eqcheck $$u: no routed netlist, run make pnr first"; exit 1; }; \
	  rm -rf $$e; mkdir -p $$e/in; start=$$(date +%s); \
	  $(GATESYN) ref --top $$u $(foreach l,$(EQ_LIBS),--lib $(l)) -o $$e/in/ref.v \
	    --findings $$e/in/findings.txt -f syn/pnr/$$u.f > $$e/ref.log 2>&1 \
	    || { tail -n 20 $$e/ref.log; exit 1; }; \
	  if grep -qvE '^(wire|memory|module|file|box) ' $$e/in/findings.txt; then \
	    echo "eqcheck $$u: the reference has findings that the job does not allow for:"; \
	    grep -vE '^(wire|memory|module|file|box) ' $$e/in/findings.txt | head -n 20; exit 1; fi; \
	  cp $$net $$e/in/net.v; \
	  if [ -d $$d/stages ]; then cp -r $$d/stages $$e/in/stages; hints="hints: ['in/stages']"; else hints=; fi; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$$u'"; \
	    echo "verilog_design2_top: '$$u'"; \
	    echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(EQ_LIBS),'$(l)'))]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['i_clk']"; \
	    echo "$$hints"; \
	    echo "threads: $(THREADS)"; \
	    echo "budget_wall_s: $(EQ_BUDGET)"; \
	    echo "report_json: 'report.json'"; } > $$e/job.yaml; \
	  ( cd $$(realpath $$e) && $(EQCHECK) --config job.yaml ) > $$e/eqcheck.log 2>&1 || rc=$$?; \
	  grep -h 'Verdict' $$e/eqcheck.log || echo "eqcheck $$u: no verdict in $$e/eqcheck.log"; \
	  echo "eqcheck $$u: exit $${rc:-0} after $$(( $$(date +%s) - start )) s"; \
	  [ -z "$$rc" ] || exit 1; \
	done
