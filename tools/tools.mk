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

.PHONY: elab synth synth-report synth-units synth-units-report pnr equiv tools-check layout-check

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
SYNTH_DIR   = $(BUILD_DIR)/synth
SYNTH_LIBS  = $(wildcard $(ASAP7_WC)) $(ASAP7_MACRO)
SYNTH_FLAGS ?=

synth: tools-check
	@mkdir -p $(SYNTH_DIR); start=$$(date +%s); \
	$(GATESYN) --top $(TOP) $(foreach l,$(ASAP7_WC) $(ASAP7_MACRO),--lib $(l)) \
	  --threads $(THREADS) $(foreach d,$(DONT_USE),--dont-use '$(d)') --same-polarity \
	  --sdc syn/asb_top.sdc $(SYNTH_FLAGS) --stat $(SYNTH_DIR)/$(TOP).stat -o $(SYNTH_DIR)/$(TOP).v -F rtl/asb_default.f \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }; \
	echo "synthesis: $$(( $$(date +%s) - start )) s on $(THREADS) threads"; \
	grep -h 'FLOW-04[0-6]' $(SYNTH_DIR)/synth.log; \
	$(MAKE) --no-print-directory synth-report SYNTH_TOP=$(TOP) SYNTH_NETLIST=$(SYNTH_DIR)/$(TOP).v \
	  SYNTH_SDC=syn/asb_top.sdc SYNTH_REPORT=$(SYNTH_DIR)/$(TOP).timing

# Area, the worst setup slack and the ten worst endpoints of one netlist
synth-report:
	@$(GATESYN) tools/synth_report.tcl $(SYNTH_TOP) $(SYNTH_NETLIST) $(SYNTH_SDC) $(SYNTH_REPORT) \
	  $(SYNTH_LIBS) > $(SYNTH_REPORT).log 2>&1 || { tail -n 20 $(SYNTH_REPORT).log; exit 1; }
	@sed -n '1p;/ cells$$/p;/^wns/p;/^Endpoint .*, from /p' $(SYNTH_REPORT)

# Each unit of the top at full size, from the same options, for a top that
# does not finish in time
SYNTH_UNITS ?= asb_demap asb_frm_rx asb_chase asb_syn asb_blk_mem asb_bch_pool asb_sched \
               asb_flip asb_egress asb_tx asb_csr

synth-units: tools-check
	@set -e; for u in $(SYNTH_UNITS); do \
	  d=$(SYNTH_DIR)/$$u; mkdir -p $$d; start=$$(date +%s); \
	  grep -v '^-G' syn/pnr/$$u.f > $$d/sources.f; \
	  rc=0; $(GATESYN) --top $$u $(foreach l,$(ASAP7_WC) $(ASAP7_MACRO),--lib $(l)) \
	    --threads $(THREADS) $(foreach d,$(DONT_USE),--dont-use '$(d)') --same-polarity \
	    --sdc syn/asb_unit.sdc -o $$d/$$u.v -f $$d/sources.f > $$d/synth.log 2>&1 || rc=$$?; \
	  echo "synthesis $$u: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	  grep -h 'FLOW-04[0-6]' $$d/synth.log || tail -n 5 $$d/synth.log; \
	done
	@$(MAKE) --no-print-directory synth-units-report

synth-units-report:
	@for u in $(SYNTH_UNITS); do d=$(SYNTH_DIR)/$$u; \
	  test -f $$d/$$u.v || { echo "synthesis $$u: no netlist"; continue; }; \
	  $(MAKE) --no-print-directory synth-report SYNTH_TOP=$$u SYNTH_NETLIST=$$d/$$u.v \
	    SYNTH_SDC=syn/asb_unit.sdc SYNTH_REPORT=$$d/$$u.timing || true; \
	done

# -----------------------------------------------------------------------------
# Layout, unit by unit, at reduced sizes
# -----------------------------------------------------------------------------
PNR_UNITS ?= asb_frm_rx asb_chase asb_egress asb_tx_rem asb_csr asb_demap asb_bch_pool \
             asb_flip asb_sched asb_syn asb_blk_mem
PNR_BASE   = results/asap7/$(UNIT)/base
PNR_DIR    = $(BUILD_DIR)/pnr/$(UNIT)
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$(UNIT) \
               SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/netlist.v NUM_CORES=$(THREADS) \
               OPENROAD_EXE=$$(command -v $(LAYPNR)) WORK_HOME=$(CURDIR)/$(PNR_DIR)

.PHONY: pnr-table

# Pattern rules are not searched for phony targets, so pnr-% is not listed
# there. Every unit is laid out even when an earlier one fails, and the
# table shows all.
pnr: layout-check
	@failed=; for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$u || failed="$$failed $$u"; done; \
	  $(MAKE) --no-print-directory pnr-table; \
	  [ -z "$$failed" ] || { echo "pnr failed:$$failed"; exit 1; }

pnr-table:
	@$(PYTHON) syn/pnr/table.py $(BUILD_DIR)/pnr $(PNR_UNITS)

pnr-%: UNIT = $*
pnr-%: layout-check
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR); start=$$(date +%s); \
	echo "pnr $(UNIT): synthesis"; \
	$(GATESYN) --top $(UNIT) $(foreach l,$(ASAP7_WC) $(ASAP7_MACRO),--lib $(l)) \
	  --threads $(THREADS) $(foreach d,$(DONT_USE),--dont-use '$(d)') --same-polarity \
	  --sdc syn/asb_unit.sdc --stages $(PNR_DIR)/stages --stat $(PNR_DIR)/synth.stat \
	  -o $(PNR_DIR)/netlist.v -f syn/pnr/$(UNIT).f \
	  > $(PNR_DIR)/synth.log 2>&1 || { tail -n 40 $(PNR_DIR)/synth.log; exit 1; }; \
	grep -h 'FLOW-04[02]' $(PNR_DIR)/synth.log || true; \
	echo "pnr $(UNIT): layout"; \
	$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; \
	  echo "signoff: FAILED (layout stopped, see flow.log)" > $(PNR_DIR)/signoff.txt; exit 1; }; \
	$(MAKE) --no-print-directory signoff-$(UNIT); rc=$$?; \
	echo "pnr $(UNIT): $$(( $$(date +%s) - start )) s on $(THREADS) threads" | tee -a $(PNR_DIR)/signoff.txt; \
	exit $$rc

# sign-off of a routed unit alone
signoff-%: UNIT = $*
signoff-%: layout-check
	@rc=0; $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff run \
	  > $(PNR_DIR)/signoff.log 2>&1 || rc=$$?; \
	sed -n '/^corner /,$$p' $(PNR_DIR)/signoff.log | grep -v '^\[WARNING' > $(PNR_DIR)/signoff.txt; \
	cat $(PNR_DIR)/signoff.txt; \
	[ $$rc = 0 ] || { tail -n 20 $(PNR_DIR)/signoff.log; exit 1; }

# -----------------------------------------------------------------------------
# Equivalence of each routed netlist with its RTL
# -----------------------------------------------------------------------------
# The checker refuses inputs in its working folder, so they go one folder
# below it. Synthesis merges constant and duplicate registers, so registers
# are compared free, in mode replace, not paired one to one. Where the RTL
# holds an x, the reference leaves it open and the job takes it as don't care.
EQ_BUDGET ?= 3600
EQ_LIBS    = $(wildcard $(ASAP7_WC)) $(ASAP7_MACRO)
EQ_DIR     = $(PNR_DIR)/eqcheck

.PHONY: equiv-table

equiv: layout-check
	@failed=; for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$u || failed="$$failed $$u"; done; \
	  $(MAKE) --no-print-directory pnr-table; \
	  [ -z "$$failed" ] || { echo "equiv failed:$$failed"; exit 1; }

equiv-%: UNIT = $*
equiv-%: layout-check
	@net=$(PNR_DIR)/$(PNR_BASE)/6_final.v; rm -f $(PNR_DIR)/equiv.txt; \
	test -f $$net || { echo "eqcheck $(UNIT): no routed netlist, run make pnr first"; \
	  echo "not run (no routed netlist)" > $(PNR_DIR)/equiv.txt; exit 1; }; \
	rm -rf $(EQ_DIR); mkdir -p $(EQ_DIR)/in; start=$$(date +%s); \
	$(GATESYN) ref --top $(UNIT) $(foreach l,$(EQ_LIBS),--lib $(l)) -o $(EQ_DIR)/in/ref.v \
	  --findings $(EQ_DIR)/in/findings.txt -f syn/pnr/$(UNIT).f > $(EQ_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $(EQ_DIR)/ref.log; echo "not run (reference failed)" > $(PNR_DIR)/equiv.txt; exit 1; }; \
	if grep -qvE '^(wire|memory|module|file|box|x) ' $(EQ_DIR)/in/findings.txt; then \
	  echo "eqcheck $(UNIT): the reference has findings that the job does not allow for:"; \
	  grep -vE '^(wire|memory|module|file|box|x) ' $(EQ_DIR)/in/findings.txt | head -n 20; \
	  echo "not run (reference findings)" > $(PNR_DIR)/equiv.txt; exit 1; fi; \
	golden_x=free; verdict=equivalent; \
	if grep -q '^x ' $(EQ_DIR)/in/findings.txt; then golden_x=dont_care; \
	  verdict="equivalent, x of the RTL as don't care"; \
	  echo "eqcheck $(UNIT): an x of the RTL may take any value:"; grep '^x ' $(EQ_DIR)/in/findings.txt; fi; \
	cp $$net $(EQ_DIR)/in/net.v; \
	cp -r $(PNR_DIR)/stages $(EQ_DIR)/in/stages; \
	clocks="'i_clk'"; grep -q 'input i_pclk' $(EQ_DIR)/in/net.v && clocks="'i_clk', 'i_pclk'"; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(EQ_LIBS),'$(l)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$$clocks]"; \
	  case "$$clocks" in *pclk*) echo "control_rule: off";; esac; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET)"; \
	  echo "report_json: 'report.json'"; } > $(EQ_DIR)/job.yaml; \
	rc=0; ( cd $$(realpath $(EQ_DIR)) && $(EQCHECK) --config job.yaml ) > $(EQ_DIR)/eqcheck.log 2>&1 || rc=$$?; \
	grep -h 'Verdict' $(EQ_DIR)/eqcheck.log || echo "eqcheck $(UNIT): no verdict in $(EQ_DIR)/eqcheck.log"; \
	if [ $$rc = 0 ]; then echo "$$verdict" > $(PNR_DIR)/equiv.txt; \
	else echo "not proven (exit $$rc)" > $(PNR_DIR)/equiv.txt; fi; \
	echo "eqcheck $(UNIT): exit $$rc after $$(( $$(date +%s) - start )) s"; \
	[ $$rc = 0 ]

# -----------------------------------------------------------------------------
# Gate-level simulation from X, cell models without timing
# -----------------------------------------------------------------------------
# A failed cocotb test can still exit 0, so the results file decides.
GLS_DIR    = $(BUILD_DIR)/gls
GLS_CELLS  = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_UNIT  ?= asb_demap
GLS_TEST  ?= demap
GLS_PY     = $(CURDIR)/$(VPY)
GLS_ENV    = TOPLEVEL_LANG=verilog PYGPI_PYTHON_BIN=$(GLS_PY) \
             GPI_USERS="$$($(GLS_PY) -c 'import find_libpython; print(find_libpython.find_libpython())');$$($(GLS_PY) -c 'import cocotb_tools.config as c; print(c.pygpi_entry_point())')"

.PHONY: gls gls-unit gls-top

gls: gls-unit gls-top

# the unit's own cocotb test on the netlist of make pnr-$(GLS_UNIT)
gls-unit: venv sim-check
	@net=$(BUILD_DIR)/pnr/$(GLS_UNIT)/netlist.v; d=$(GLS_DIR)/$(GLS_UNIT); \
	test -f $$net || { echo "gls $(GLS_UNIT): no netlist, run make pnr-$(GLS_UNIT) first"; exit 1; }; \
	rm -rf $$d; mkdir -p $$d; start=$$(date +%s); \
	( cd $$d && $(GLS_ENV) COCOTB_TEST_MODULES=test_$(GLS_TEST) COCOTB_TOPLEVEL=$(GLS_UNIT) \
	  COCOTB_RESULTS_FILE=$(CURDIR)/$$d/results.xml \
	  PYTHONPATH=$(CURDIR)/dv/unit/$(GLS_TEST):$(PYTHONPATH) \
	  $(POPPY) sim --timescale 1ns/1ps -nospecify --threads $(THREADS) \
	    -vpi $$($(GLS_PY) -m cocotb_tools.config --lib-name-path vpi icarus) \
	    $(GLS_CELLS) $(CURDIR)/$$net --top $(GLS_UNIT) ) > $$d/sim.log 2>&1 || true; \
	echo "gls $(GLS_UNIT): $$(( $$(date +%s) - start )) s"; \
	$(VPY) -c "import sys; sys.path.insert(0, 'dv'); from asb_paths import check_results; \
	  check_results('$$d/results.xml', 'gls $(GLS_UNIT)')" && echo "gls $(GLS_UNIT): passed"

# the netlist of make synth, reset from X, control outputs watched
gls-top: sim-check
	@net=$(SYNTH_DIR)/$(TOP).v; d=$(GLS_DIR)/$(TOP); \
	test -f $$net || { echo "gls $(TOP): no netlist, run make synth first"; exit 1; }; \
	rm -rf $$d; mkdir -p $$d; start=$$(date +%s); rc=0; \
	$(POPPY) sim --timescale 1ns/1ps -nospecify --threads $(THREADS) $(GLS_CELLS) \
	  -F rtl/asb_sim_models.f $$net dv/gls/tb_top_reset.sv --top tb_top_reset > $$d/sim.log 2>&1 || rc=$$?; \
	tail -n 12 $$d/sim.log; \
	echo "gls $(TOP): exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -q 'all control outputs known' $$d/sim.log && [ $$rc = 0 ]
