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

.PHONY: elab synth synth-report synth-units pnr equiv tools-check layout-check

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
	done; \
	echo "elab pas"; \
	$(GATESYN) lint --top asb_pas_top --rules chip --no-latches --check-all --threads $(THREADS) \
	  --ours rtl/sim/fakeregfile_64x64.sv \
	  -F rtl/pas/asb_pas.f > $(BUILD_DIR)/elab/pas.log 2>&1 || { cat $(BUILD_DIR)/elab/pas.log; exit 1; }; \
	tail -n 3 $(BUILD_DIR)/elab/pas.log

# -----------------------------------------------------------------------------
# Full-size synthesis at the slow corner, unit by unit, joined at the top
# -----------------------------------------------------------------------------
# The whole top does not fit in memory as one run. Each unit is synthesized
# once at full size from its layout list without the size parameters, the
# top's own logic is synthesized with the units as black boxes, and the
# netlists are joined. A unit netlist is reused while it is newer than its
# sources and its constraints. The joined netlist is written only
# when every unit has one, and it is timed as a whole with the top
# constraints. The units' defaults are the sizes of the default build.
SYNTH_DIR    = $(BUILD_DIR)/synth
SYNTH_LIBS   = $(wildcard $(ASAP7_WC)) $(ASAP7_MACRO)
SYNTH_FLAGS ?=
# The figures have synthesis build and keep the buffer trees of the fanout
# limit of syn/asb_synth.sdc rather than leave them to layout.
SYNTH_OPTS   = $(foreach l,$(ASAP7_WC) $(ASAP7_MACRO),--lib $(l)) --threads $(THREADS) \
               $(foreach d,$(DONT_USE),--dont-use '$(d)') --same-polarity \
               --sdc syn/asb_synth.sdc --figures 'pin_trees 8 hand_over 0' $(SYNTH_FLAGS)
TOP_UNITS   := asb_demap asb_frm_rx asb_chase asb_syn asb_blk_mem asb_bch_pool asb_sched \
               asb_flip asb_egress asb_tx asb_csr
SYNTH_UNITS ?= $(TOP_UNITS)
SYNTH_JOINED = $(SYNTH_DIR)/$(TOP).v

synth_sources = $(filter rtl/%,$(shell cat syn/pnr/$(1).f))

# Modules of a unit that are built once for all their instances, with the
# ports of the text, rather than once in each of their 48 places.
SYNTH_KEEP_asb_flip = asb_flip_tog_bank asb_flip_syn_bank asb_flip_form
synth_keep          = $(if $(SYNTH_KEEP_$(1)),$(foreach m,$(SYNTH_KEEP_$(1)),--keep $(m)) --keep-ports)

.PHONY: synth-glue synth-join synth-table

synth: tools-check
	@failed=; for u in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit-$$u || failed="$$failed $$u"; done; \
	$(MAKE) --no-print-directory synth-glue || failed="$$failed glue"; \
	$(MAKE) --no-print-directory synth-join || failed="$$failed join"; \
	$(MAKE) --no-print-directory synth-links || failed="$$failed links"; \
	$(MAKE) --no-print-directory synth-table; \
	$(MAKE) --no-print-directory synth-pas || failed="$$failed $(PAS_TOP)"; \
	[ -z "$$failed" ] || { echo "synth failed:$$failed"; exit 1; }

synth-units: tools-check
	@failed=; for u in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit-$$u || failed="$$failed $$u"; done; \
	$(MAKE) --no-print-directory synth-table; \
	[ -z "$$failed" ] || { echo "synth-units failed:$$failed"; exit 1; }

# A unit fails where its estimate misses the clock or the clock was relaxed
# for it, and where its report lacks the summary. Above 4 million cells the
# estimate leaves out the paths across the borders of modules built apart,
# so there the netlist read back must meet the clock too. The check reads
# the log of the netlist in use, so a netlist that is reused fails again.
synth-unit-%: tools-check
	@$(MAKE) --no-print-directory $(SYNTH_DIR)/$*/netlist.v $(SYNTH_DIR)/$*/timing || exit 1; \
	if grep -qE 'FLOW-040.* missed by|FLOW-042' $(SYNTH_DIR)/$*/synth.log; then \
	  echo "synthesis $*: the estimate misses the clock"; exit 1; fi; \
	ws=$$(awk '$$1 == "setup_ws_ps" { print $$2 }' $(SYNTH_DIR)/$*/timing); \
	[ -n "$$ws" ] || { rm -f $(SYNTH_DIR)/$*/timing; echo "synthesis $*: the timing report has no summary"; exit 1; }; \
	if grep -q 'FLOW-040.*across borders of modules is not known' $(SYNTH_DIR)/$*/synth.log; then \
	  case "$$ws" in [0-9]*) ;; *) echo "synthesis $*: the estimate leaves out paths across modules, and the netlist read back misses the clock by $$ws ps"; exit 1;; esac; fi

.SECONDEXPANSION:

# one unit at full size; a run that fails or is stopped leaves no netlist
$(SYNTH_DIR)/%/netlist.v: syn/pnr/%.f $$(call synth_sources,$$*) syn/asb_unit.sdc syn/asb_synth.sdc
	@mkdir -p $(@D); rm -f $@ $(@D)/timing; start=$$(date +%s); \
	grep -v '^-G' syn/pnr/$*.f > $(@D)/sources.f; \
	rc=0; $(GATESYN) --top $* $(SYNTH_OPTS) $(call synth_keep,$*) --sdc syn/asb_unit.sdc \
	  --stat $(@D)/synth.stat -o $(@D)/partial.v -f $(@D)/sources.f > $(@D)/synth.log 2>&1 || rc=$$?; \
	echo "synthesis $*: exit $$rc after $$(( $$(date +%s) - start )) s on $(THREADS) threads"; \
	grep -h 'FLOW-04[0-6]' $(@D)/synth.log || tail -n 5 $(@D)/synth.log; \
	[ $$rc = 0 ] && mv $(@D)/partial.v $@

$(SYNTH_DIR)/%/timing: $(SYNTH_DIR)/%/netlist.v tools/synth_report.tcl
	@$(MAKE) --no-print-directory synth-report SYNTH_TOP=$* SYNTH_NETLIST=$< \
	  SYNTH_SDC=syn/asb_unit.sdc SYNTH_REPORT=$@.partial && mv $@.partial $@

# the top's own logic, every unit a black box
synth-glue: tools-check
	@d=$(SYNTH_DIR)/glue; mkdir -p $$d; rm -f $$d/netlist.v; start=$$(date +%s); \
	rc=0; $(GATESYN) --top $(TOP) $(SYNTH_OPTS) $(foreach u,$(TOP_UNITS),--blackbox $(u)) \
	  --sdc syn/asb_top.sdc --stat $$d/synth.stat -o $$d/partial.v -F rtl/asb_default.f \
	  > $$d/synth.log 2>&1 || rc=$$?; \
	echo "synthesis $(TOP) without its units: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -h 'FLOW-04[0-6]' $$d/synth.log || tail -n 5 $$d/synth.log; \
	if grep -qE 'FLOW-040.* missed by|FLOW-042' $$d/synth.log; then rc=1; fi; \
	[ $$rc = 0 ] && mv $$d/partial.v $$d/netlist.v

# The unit netlists are built at their default parameters, so the
# parameter values that the top gives each black box are dropped, and each
# unit's ports at the top's values must match those of its netlist.
SYNTH_JOIN_MAX_CELLS ?= 4000000

synth-join:
	@rm -f $(SYNTH_JOINED) $(SYNTH_DIR)/$(TOP).timing; missing=; \
	for u in $(TOP_UNITS); do test -f $(SYNTH_DIR)/$$u/netlist.v || missing="$$missing $$u"; done; \
	test -f $(SYNTH_DIR)/glue/netlist.v || missing="$$missing glue"; \
	[ -z "$$missing" ] || { echo "synthesis $(TOP): not joined, no netlist of$$missing"; exit 1; }; \
	for u in $(TOP_UNITS); do \
	  params=$$(sed -nE "s/^  $$u #\((.*)\) u_[a-z_0-9]+ \($$/\1/p" $(SYNTH_DIR)/glue/netlist.v \
	    | tr ',' '\n' | sed -E "s/^ *\.([A-Za-z_0-9]+)\(32'sh([0-9a-fA-F]+)\)$$/\1 0x\2/; s/^ *\.([A-Za-z_0-9]+)\(1'b([01])\)$$/\1 \2/" \
	    | while read name value; do printf -- '-G %s=%d ' $$name $$value; done); \
	  $(GATESYN) ports --top $$u $$params -F rtl/asb_sim_models.f -f $(SYNTH_DIR)/$$u/sources.f \
	    -o $(SYNTH_DIR)/$$u/ports.json \
	    > $(SYNTH_DIR)/$$u/ports.log 2>&1 || { tail -n 5 $(SYNTH_DIR)/$$u/ports.log; exit 1; }; \
	  $(PYTHON) tools/join_ports.py $$u $(SYNTH_DIR)/$$u/netlist.v $(SYNTH_DIR)/$$u/ports.json \
	    || { echo "synthesis $(TOP): the ports of $$u differ from those the top expects ($$params)"; exit 1; }; \
	done; \
	{ for u in $(TOP_UNITS); do cat $(SYNTH_DIR)/$$u/netlist.v; done; \
	  sed -E 's/^(  asb_[a-z_]+) #\(.*\) (u_[a-z_0-9]+ \()$$/\1 \2/' $(SYNTH_DIR)/glue/netlist.v; \
	} > $(SYNTH_JOINED).partial; \
	dup=$$(grep -h '^module ' $(SYNTH_JOINED).partial | sort | uniq -d); \
	[ -z "$$dup" ] || { echo "synthesis $(TOP): modules defined twice: $$dup"; exit 1; }; \
	if grep -qE '^  asb_[a-z_]+ #\(' $(SYNTH_JOINED).partial; then \
	  echo "synthesis $(TOP): a unit instance keeps its parameters"; exit 1; fi; \
	mv $(SYNTH_JOINED).partial $(SYNTH_JOINED); \
	echo "synthesis $(TOP): joined $(words $(TOP_UNITS)) units and the top, ports checked"

# The joined netlist of 9.4 million cells is not read back whole: a read of
# the 9.2 million before the fanout limit ran out of 16 GB while still
# parsing. Every path between two units, or between a unit and the top's
# registers, is timed instead in a netlist of a group of units, with the
# others as black boxes, under the top constraints. The groups cover every
# pair of linked units and keep the netlists of each under SYNTH_GROUP_MB of
# text. A group without its report, or with a negative slack between its
# units, fails the target.
SYNTH_GROUP_MB ?= 250
SYNTH_LINKS     = $(SYNTH_DIR)/links

synth-links:
	@test -f $(SYNTH_JOINED) || { echo "synthesis $(TOP): links not timed, no joined netlist"; exit 1; }; \
	rm -rf $(SYNTH_LINKS); mkdir -p $(SYNTH_LINKS); glue=$(SYNTH_DIR)/glue/netlist.v; \
	$(PYTHON) tools/synth_groups.py $$glue $(SYNTH_DIR) $(SYNTH_GROUP_MB) $(TOP_UNITS) \
	  > $(SYNTH_LINKS)/groups.txt || exit 1; \
	failed=; n=0; while read -r group; do n=$$((n + 1)); \
	  instances=top; net=$(SYNTH_LINKS)/group$$n.v; start=$$(date +%s); \
	  { for u in $(TOP_UNITS); do \
	      case " $$group " in \
	        *" $$u "*) cat $(SYNTH_DIR)/$$u/netlist.v; \
	                   instances="$$instances $$(sed -nE "s/^  $$u (#\(.*\) )?(u_[a-z_0-9]+) \($$/\2/p" $$glue)";; \
	        *) cat $(SYNTH_DIR)/$$u/box.v;; \
	      esac; done; \
	    sed -E 's/^(  asb_[a-z_]+) #\(.*\) (u_[a-z_0-9]+ \()$$/\1 \2/' $$glue; } > $$net; \
	  SYNTH_INSTANCES="$$instances" $(MAKE) --no-print-directory synth-report SYNTH_TOP=$(TOP) \
	    SYNTH_NETLIST=$$net SYNTH_SDC=syn/asb_top.sdc SYNTH_REPORT=$(SYNTH_LINKS)/group$$n.timing \
	    < /dev/null > /dev/null || { echo "synthesis $(TOP): group $$n ($$group) not timed"; failed=1; continue; }; \
	  rm -f $$net; \
	  between=$$(awk '$$1 == "between_ws_ps" { print $$2 }' $(SYNTH_LINKS)/group$$n.timing); \
	  echo "synthesis $(TOP): group $$n ($$group), worst path between units $$between ps, $$(( $$(date +%s) - start )) s"; \
	  case "$$between" in [0-9]*) ;; *) failed=1;; esac; \
	done < $(SYNTH_LINKS)/groups.txt; \
	[ $$n -gt 0 ] || { echo "synthesis $(TOP): no group to time"; exit 1; }; \
	[ -z "$$failed" ] || { echo "synthesis $(TOP): a path between units misses the clock or is not timed"; exit 1; }

# Cells, area, flops, macros and worst setup slack per unit and in total,
# beside the slack that synthesis estimates once layout has buffered the
# large fanouts. The top's own logic is the whole less the units.
synth-table:
	@for u in $(TOP_UNITS) $(TOP); do \
	  r=$(SYNTH_DIR)/$$u/timing; l=$(SYNTH_DIR)/$$u/synth.log; \
	  [ $$u = $(TOP) ] && { r=$(SYNTH_DIR)/$(TOP).timing; l=$(SYNTH_DIR)/glue/synth.log; }; \
	  if [ -f $$r ]; then sed -n '/^summary/,/^setup_ws_ps/p' $$r; \
	  else echo "summary        $$u"; echo "missing        no report"; fi; \
	  [ $$u = $(TOP) ] && [ -f $(SYNTH_JOINED) ] && echo "joined         yes"; \
	  [ $$u = $(TOP) ] && cat $(SYNTH_LINKS)/group*.timing 2>/dev/null \
	    | awk '$$1 == "between_ws_ps" { n++; if (n == 1 || $$2 + 0 < w + 0 || $$2 !~ /^-?[0-9]/) w = $$2 } \
	           END { if (n) print "between_ws_ps " w }'; \
	  [ $$u = $(TOP) ] && grep -sh 'FLOW-040' $$l \
	    | sed -E 's/.* ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/glue \1 \3 \2/'; \
	  grep -sh 'FLOW-040' $$l | sed -E \
	    -e 's/.* met with ([0-9.]+) ps .*/estimate_ps \1/' -e 's/.* missed by ([0-9.]+) ps.*/estimate_ps -\1/'; \
	done | awk -f tools/synth_table.awk

# One module of a unit alone, from the unit's layout list, at the unit
# constraints and with the module's parameters, timed between registers. It
# sizes the parts of a unit and serves a module whose inputs are all
# registered in its unit, where the port delays of the unit would not apply.
# Modules named in MODULE_BOXES stay black boxes.
MODULE        ?=
MODULE_UNIT   ?= asb_flip
MODULE_PARAMS ?=
MODULE_REGS   ?=
MODULE_BOXES  ?=
MODULE_DIR     = $(SYNTH_DIR)/module/$(MODULE)$(subst =,,$(subst -G,_,$(MODULE_PARAMS)))

.PHONY: synth-module

synth-module: tools-check
	@test -n "$(MODULE)" || { echo "synth-module: set MODULE"; exit 1; }
	@d=$(MODULE_DIR); mkdir -p $$d; rm -f $$d/netlist.v $$d/timing; start=$$(date +%s); \
	{ grep -v '^-G' syn/pnr/$(MODULE_UNIT).f; for g in $(MODULE_PARAMS); do echo $$g; done; } > $$d/sources.f; \
	rc=0; $(GATESYN) --top $(MODULE) $(SYNTH_OPTS) $(foreach m,$(MODULE_BOXES),--blackbox $(m)) \
	  --sdc syn/asb_unit.sdc --stat $$d/synth.stat \
	  -o $$d/partial.v -f $$d/sources.f > $$d/synth.log 2>&1 || rc=$$?; \
	echo "synthesis $(MODULE) $(MODULE_PARAMS): exit $$rc after $$(( $$(date +%s) - start )) s on $(THREADS) threads"; \
	grep -h 'FLOW-04[0-2]' $$d/synth.log || tail -n 5 $$d/synth.log; \
	[ $$rc = 0 ] || exit 1; mv $$d/partial.v $$d/netlist.v; \
	$(GATESYN) tools/synth_module.tcl $(MODULE) $$d/netlist.v syn/asb_unit.sdc $$d/timing.partial \
	  "$(MODULE_REGS)" $(SYNTH_LIBS) > $$d/timing.log 2>&1 || { tail -n 20 $$d/timing.log; exit 1; }; \
	mv $$d/timing.partial $$d/timing; \
	sed -n '/^summary/,/^reg_ws_ps/p' $$d/timing; grep -A1 '^registers' $$d/timing

# Area, the worst setup slack and the ten worst endpoints of one netlist
synth-report:
	@$(GATESYN) tools/synth_report.tcl $(SYNTH_TOP) $(SYNTH_NETLIST) $(SYNTH_SDC) $(SYNTH_REPORT) \
	  $(SYNTH_LIBS) > $(SYNTH_REPORT).log 2>&1 || { tail -n 20 $(SYNTH_REPORT).log; exit 1; }
	@sed -n '/^summary/,/^setup_ws_ps/p' $(SYNTH_REPORT)

# -----------------------------------------------------------------------------
# Full-size synthesis of Assabet-PAS, unit by unit, joined at its top
# -----------------------------------------------------------------------------
# The steps of the FEC top, from the block's one layout list without its size
# parameters. A unit whose estimate misses its clock fails the target, and so
# does a unit, glue or join without its netlist, and a joined top without its
# report.
PAS_UNITS    := asb_pas_match asb_pas_dematch asb_pas_tx_in asb_pas_tx_out asb_pas_rx_in asb_pas_rx_out \
                asb_pas_csr
PAS_LIST      = syn/pnr/$(PAS_TOP).f
PAS_JOINED    = $(SYNTH_DIR)/$(PAS_TOP).v
PAS_NETLISTS  = $(foreach u,$(PAS_UNITS),$(SYNTH_DIR)/$(u)/netlist.v)

.PHONY: synth-pas synth-pas-glue synth-pas-join synth-pas-table

synth-pas: tools-check
	@failed=; for u in $(PAS_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit-$$u || failed="$$failed $$u"; done; \
	$(MAKE) --no-print-directory synth-pas-glue || failed="$$failed glue"; \
	$(MAKE) --no-print-directory synth-pas-join || failed="$$failed join"; \
	$(MAKE) --no-print-directory synth-pas-table; \
	[ -z "$$failed" ] || { echo "synth $(PAS_TOP) failed:$$failed"; exit 1; }

$(PAS_NETLISTS): $(SYNTH_DIR)/%/netlist.v: $(PAS_LIST) $(call synth_sources,$(PAS_TOP)) syn/asb_unit.sdc syn/asb_synth.sdc
	@mkdir -p $(@D); rm -f $@ $(@D)/timing; start=$$(date +%s); \
	grep -v '^-G' $(PAS_LIST) > $(@D)/sources.f; \
	rc=0; $(GATESYN) --top $* $(SYNTH_OPTS) --sdc syn/asb_unit.sdc \
	  --stat $(@D)/synth.stat -o $(@D)/partial.v -f $(@D)/sources.f > $(@D)/synth.log 2>&1 || rc=$$?; \
	echo "synthesis $*: exit $$rc after $$(( $$(date +%s) - start )) s on $(THREADS) threads"; \
	grep -h 'FLOW-04[0-6]' $(@D)/synth.log || tail -n 5 $(@D)/synth.log; \
	[ $$rc = 0 ] && mv $(@D)/partial.v $@

# the top's own logic, every unit a black box
synth-pas-glue: tools-check
	@d=$(SYNTH_DIR)/pas_glue; mkdir -p $$d; rm -f $$d/netlist.v; start=$$(date +%s); \
	grep -v '^-G' $(PAS_LIST) > $$d/sources.f; \
	rc=0; $(GATESYN) --top $(PAS_TOP) $(SYNTH_OPTS) $(foreach u,$(PAS_UNITS),--blackbox $(u)) \
	  --sdc syn/asb_pas_top.sdc --stat $$d/synth.stat -o $$d/partial.v -f $$d/sources.f \
	  > $$d/synth.log 2>&1 || rc=$$?; \
	echo "synthesis $(PAS_TOP) without its units: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -h 'FLOW-04[0-6]' $$d/synth.log || tail -n 5 $$d/synth.log; \
	if grep -qE 'FLOW-040.* missed by|FLOW-042' $$d/synth.log; then rc=1; fi; \
	[ $$rc = 0 ] && mv $$d/partial.v $$d/netlist.v

# The ports of each unit at the parameters that the top gives it are checked
# against its netlist, as for the FEC top, and the joined block is timed as a
# whole under the block's own constraints.
synth-pas-join:
	@rm -f $(PAS_JOINED) $(SYNTH_DIR)/$(PAS_TOP).timing; missing=; glue=$(SYNTH_DIR)/pas_glue/netlist.v; \
	for u in $(PAS_UNITS); do test -f $(SYNTH_DIR)/$$u/netlist.v || missing="$$missing $$u"; done; \
	test -f $$glue || missing="$$missing glue"; \
	[ -z "$$missing" ] || { echo "synthesis $(PAS_TOP): not joined, no netlist of$$missing"; exit 1; }; \
	instances=; for u in $(PAS_UNITS); do \
	  instances="$$instances $$(sed -nE "s/^  $$u (#\(.*\) )?(u_[a-z_0-9]+) \($$/\2/p" $$glue)"; \
	  params=$$(sed -nE "s/^  $$u #\((.*)\) u_[a-z_0-9]+ \($$/\1/p" $$glue \
	    | tr ',' '\n' | sed -E "s/^ *\.([A-Za-z_0-9]+)\(32'sh([0-9a-fA-F]+)\)$$/\1 0x\2/; s/^ *\.([A-Za-z_0-9]+)\(1'b([01])\)$$/\1 \2/" \
	    | while read name value; do printf -- '-G %s=%d ' $$name $$value; done); \
	  $(GATESYN) ports --top $$u $$params -F rtl/asb_sim_models.f -f $(SYNTH_DIR)/$$u/sources.f \
	    -o $(SYNTH_DIR)/$$u/ports.json \
	    > $(SYNTH_DIR)/$$u/ports.log 2>&1 || { tail -n 5 $(SYNTH_DIR)/$$u/ports.log; exit 1; }; \
	  $(PYTHON) tools/join_ports.py $$u $(SYNTH_DIR)/$$u/netlist.v $(SYNTH_DIR)/$$u/ports.json \
	    || { echo "synthesis $(PAS_TOP): the ports of $$u differ from those the top expects ($$params)"; exit 1; }; \
	done; \
	{ for u in $(PAS_UNITS); do cat $(SYNTH_DIR)/$$u/netlist.v; done; \
	  sed -E 's/^(  asb_[a-z_]+) #\(.*\) (u_[a-z_0-9]+ \()$$/\1 \2/' $$glue; \
	} > $(PAS_JOINED).partial; \
	dup=$$(grep -h '^module ' $(PAS_JOINED).partial | sort | uniq -d); \
	[ -z "$$dup" ] || { echo "synthesis $(PAS_TOP): modules defined twice: $$dup"; exit 1; }; \
	if grep -qE '^  asb_[a-z_]+ #\(' $(PAS_JOINED).partial; then \
	  echo "synthesis $(PAS_TOP): a unit instance keeps its parameters"; exit 1; fi; \
	mv $(PAS_JOINED).partial $(PAS_JOINED); \
	echo "synthesis $(PAS_TOP): joined $(words $(PAS_UNITS)) units and the top, ports checked"; \
	cells=0; for u in $(PAS_UNITS); do \
	  n=$$(awk '$$1 == "cells" { print $$2; exit }' $(SYNTH_DIR)/$$u/timing 2>/dev/null); \
	  [ -n "$$n" ] || { echo "synthesis $(PAS_TOP): no cell count of $$u"; exit 1; }; cells=$$(( cells + n )); done; \
	if [ $$cells -gt $(SYNTH_JOIN_MAX_CELLS) ]; then \
	  echo "synthesis $(PAS_TOP): not timed as a whole, $$cells cells in the units, over SYNTH_JOIN_MAX_CELLS $(SYNTH_JOIN_MAX_CELLS)"; \
	  exit 1; fi; \
	SYNTH_INSTANCES="$$instances" $(MAKE) --no-print-directory synth-report SYNTH_TOP=$(PAS_TOP) \
	  SYNTH_NETLIST=$(PAS_JOINED) SYNTH_SDC=syn/asb_pas_top.sdc SYNTH_REPORT=$(SYNTH_DIR)/$(PAS_TOP).timing \
	  || exit 1; \
	between=$$(awk '$$1 == "between_ws_ps" { print $$2 }' $(SYNTH_DIR)/$(PAS_TOP).timing); \
	echo "synthesis $(PAS_TOP): worst path between units $$between ps"; \
	case "$$between" in [0-9]*) ;; *) echo "synthesis $(PAS_TOP): a path between units misses the clock"; exit 1;; esac

synth-pas-table:
	@for u in $(PAS_UNITS) $(PAS_TOP); do \
	  r=$(SYNTH_DIR)/$$u/timing; l=$(SYNTH_DIR)/$$u/synth.log; \
	  [ $$u = $(PAS_TOP) ] && { r=$(SYNTH_DIR)/$(PAS_TOP).timing; l=$(SYNTH_DIR)/pas_glue/synth.log; }; \
	  if [ -f $$r ]; then sed -n '/^summary/,/^setup_ws_ps/p' $$r; \
	  else echo "summary        $$u"; echo "missing        no report"; fi; \
	  [ $$u = $(PAS_TOP) ] && [ -f $(PAS_JOINED) ] && echo "joined         yes"; \
	  [ $$u = $(PAS_TOP) ] && grep -sh 'FLOW-040' $$l | head -n 1 \
	    | sed -E 's/.* ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/glue \1 \3 \2/'; \
	  grep -sh 'FLOW-040' $$l | head -n 1 | sed -E \
	    -e 's/.* met with ([0-9.]+) ps .*/estimate_ps \1/' -e 's/.* missed by ([0-9.]+) ps.*/estimate_ps -\1/' \
	    -e 's/.* no timed path has logic on it.*/estimate_ps none/'; \
	done | awk -f tools/synth_table.awk; \
	awk '$$1 == "between_ws_ps" { print "worst path between units: " $$2 " ps" }' $(SYNTH_DIR)/$(PAS_TOP).timing 2>/dev/null || true

# -----------------------------------------------------------------------------
# Layout, unit by unit, at reduced sizes
# -----------------------------------------------------------------------------
PNR_UNITS ?= asb_frm_rx asb_chase asb_egress asb_tx asb_tx_rem asb_csr asb_demap asb_bch_pool \
             asb_flip asb_sched asb_syn asb_blk_mem asb_pas_top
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
# Each unit's netlist is synthesized at its layout size (the netlist of
# make pnr-UNIT, or of make synth for a unit laid out whole, is taken when
# it is newer than the sources and of the same size) and runs in the unit's
# own cocotb test, compiled with the unit testbench wrapper where the test
# has one, and with the macro models where it holds macros. The run starts with
# dv/gls/gls_reset.py, which holds the idle inputs, leaves the data inputs
# unknown and fails if a control output is unknown after reset. The
# wrappers set the unit's size parameters, so the netlist module gets them
# declared. A failed cocotb test can still exit 0, so the results file
# decides.
GLS_DIR     = $(BUILD_DIR)/gls
GLS_CELLS   = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_UNITS  ?= csr demap egress sched bch_pool chase tx syn flip frm_rx
GLS_TIMEOUT ?= 5400
GLS_PY      = $(CURDIR)/$(VPY)
GLS_ENV     = TOPLEVEL_LANG=verilog COCOTB_RANDOM_SEED=1 PYGPI_PYTHON_BIN=$(GLS_PY) \
              GPI_USERS="$$($(GLS_PY) -c 'import find_libpython; print(find_libpython.find_libpython())');$$($(GLS_PY) -c 'import cocotb_tools.config as c; print(c.pygpi_entry_point())')"

# Per unit: size parameters (the layout list's by default), testbench top and
# wrapper sources, test environment, clocks in ps, resets, idle inputs, the
# control outputs that must be known after reset, and the tests when not all
# of the module can run on a netlist.
gls_layout_params = $(shell grep '^-G' syn/pnr/asb_$(1).f)
gls_params        = $(if $(filter undefined,$(origin GLS_$(1)_PARAMS)),$(call gls_layout_params,$(1)),$(GLS_$(1)_PARAMS))
gls_top           = $(or $(GLS_$(1)_TOP),asb_$(1))
gls_netlist       = $(or $(GLS_$(1)_NETLIST),$(GLS_DIR)/$(1)/netlist.v)
# parameters for the simulator's top, where its wrapper lacks some of the size
gls_sim_params    = $(if $(filter undefined,$(origin GLS_$(1)_SIM_PARAMS)),$(call gls_params,$(1)),$(GLS_$(1)_SIM_PARAMS))

GLS_csr_ENV       = ASB_NUM_CH=4 ASB_SCHED_EN=1 ASB_HIST_EN=1 ASB_CHASE_EN=1 ASB_PCLK_NS=7.3
GLS_csr_CLOCKS    = i_clk=2500 i_pclk=7300
GLS_csr_RESETS    = i_rst_n i_presetn
GLS_csr_IDLE      = i_psel=0 i_penable=0 i_stat=0 i_locked=0 i_hist_valid=0 i_map_busy=0
GLS_csr_CONTROLS  = o_pready o_pslverr o_irq o_cfg
# The other tests time snapshots by internal signals, which a netlist lacks.
GLS_csr_TESTS     = test_reset_values test_access_types test_unmapped test_histograms \
                    test_both_resets

GLS_demap_IDLE     = i_valid=0
GLS_demap_CONTROLS = o_valid

GLS_egress_ENV      = ASB_NUM_CH=4
GLS_egress_TB       = -F rtl/asb_sim_models.f
GLS_egress_IDLE     = i_map=0 i_rx_rst=0 i_rd_tick=0 i_rd_valid=0 i_tready=1
GLS_egress_CONTROLS = o_tvalid o_map_busy o_drop o_uncorr_blk
# The netlist runs two to five cycles a second, and the whole module (some
# 17,000 cycles) would take over an hour, so one superframe of every block
# phase, a core reset under traffic, and the four maps are run.
GLS_egress_TESTS    = test_reset_quiet test_block_phases_1x400 test_core_reset test_map_1x400_gaps \
                      test_map_2x200 test_map_1x200_2x100 test_map_4x100

GLS_sched_ENV      = ASB_NUM_CH=4
# The block state inputs come from reset registers of the syndrome unit, and
# the issue decision reads them from the first cycle, so they are held too.
GLS_sched_IDLE     = i_map=0 i_evt=0 i_nz=0 i_busy=0 i_pend=0 i_share_ok=15 \
                     i_arr_blk=0 i_sf_cnt=0 i_epoch=0 i_nblk=0
GLS_sched_CONTROLS = o_iss_valid o_iss_lane_valid o_snap_zero o_used o_lent o_borrowed o_abandon o_hist_valid

GLS_bch_pool_PRE      = $(VPY) -c "import sys; sys.path.insert(0, 'dv/unit/bch_pool'); import test_bch_pool; test_bch_pool.write_vectors()"
GLS_bch_pool_IDLE     = i_valid=0 i_lane_valid=0 i_snap_zero=0
GLS_bch_pool_CONTROLS = o_valid o_lane_valid

GLS_chase_ENV      = ASB_CHASE_EN=1 ASB_CHASE_LANES=$(patsubst -GLANES=%,%,$(filter -GLANES=%,$(call gls_params,chase)))
GLS_chase_IDLE     = i_valid=0
GLS_chase_CONTROLS = o_valid o_prefec

# the staircase check needs every remainder slice, so the test gets the
# one-channel build at full width rather than the layout's two slices
GLS_tx_PARAMS   = -GNUM_CH=1
GLS_tx_TOP      = tb_tx
GLS_tx_TB       = rtl/asb_pkg.sv rtl/asb_tx_pkg.sv dv/unit/tx/tb_tx.sv
GLS_tx_ENV      = TX_NUM_CH=1
GLS_tx_CLOCKS   = clk=2500
GLS_tx_RESETS   = rst_n
GLS_tx_IDLE     = map=0 tx_rst=0 s_axis_tvalid=0 sym_ready=1
GLS_tx_CONTROLS = s_axis_tready sym_valid space underrun discard
# The whole module would take some hours on this netlist, so the run keeps
# the test that checks the staircase parity over a superframe and a half.
GLS_tx_TESTS    = map_1x400g

GLS_syn_TOP      = tb_syn
GLS_syn_TB       = rtl/asb_pkg.sv rtl/asb_syn_pkg.sv rtl/lib/asb_ram_sp.sv rtl/lib/asb_ram_1r1w.sv \
                   rtl/asb_blk_mem_tog.sv rtl/asb_blk_mem.sv -F rtl/asb_sim_models.f dv/unit/syn/tb_syn.sv
GLS_syn_IDLE     = i_valid=0 i_rx_rst=0 i_iss_valid=0 i_clr_valid=0 i_upd_valid=0 i_tog_valid=0 i_mem_direct=0
GLS_syn_CONTROLS = o_arr_tick o_arr_row_valid o_arr_wr o_arr_rd o_evt o_srd_valid o_rd_tick o_rd_valid o_tog_ready
# The unit test needs about 6,000 cycles and a model of all 48 banks, so the
# netlist runs a shorter arrival and readout test whose model holds the banks
# that the layout size leaves out at zero.
GLS_syn_MODULE   = gls_syn
GLS_syn_TESTS    = test_arrival_layout
# the harness has no BUILT_BANKS, which the netlist declares at its layout value
GLS_syn_SIM_PARAMS = -GNUM_CH=1

# The layout size builds four banks and drops the flips into the others.
# The tests run with a model that drops them too. Left out are the row
# burst, the column vector wait and the busy timing, whose flips all fall in
# the other banks, and the block-event assertion, which a netlist lacks.
GLS_flip_MODULE   = gls_flip
GLS_flip_TB       = -F rtl/asb_sim_models.f
GLS_flip_ENV      = ASB_NUM_CH=1
GLS_flip_TESTS    = test_random_ops test_random_no_late test_epoch_discard test_generation_discard \
                    test_sizing_drain test_sizing_drain_rmw test_sizing_drain_bound test_drain_bound \
                    test_drain_worst test_upd_order
GLS_flip_IDLE     = i_map=0 i_epoch=0 i_evt_ticks=0 i_iss_valid=0 i_res_valid=0 i_tog_ready=1
GLS_flip_CONTROLS = o_clr_valid o_upd_valid o_tog_valid o_busy o_pend o_share_ok o_idle o_stall \
                    o_stale o_tail_reject o_late_reject o_dec_fail

# The frm_rx testbench holds the four-channel and the one-channel aligner
# side by side. Each size is synthesized on its own and renamed, and a
# wrapper under the RTL's name picks the netlist by NUM_CH.
GLS_frm_rx_TOP      = tb_frm_rx
GLS_frm_rx_NETLIST  = $(GLS_DIR)/frm_rx/sizes.v
GLS_frm_rx_TB       = rtl/asb_pkg.sv dv/gls/asb_frm_rx_sizes.sv dv/unit/frm_rx/tb_frm_rx.sv
GLS_frm_rx_IDLE     = i_tb_single=0 i_tb_valid=0 i_tb_seed=0 i_tb_offset=0 i_ovl0_en=0 i_ovl1_en=0 \
                      i_map=0 i_rx_rst=0 i_sync_thr=4 i_lock_cnt=2 i_unlock_cnt=3
# valid, loss of frame, lock and locked of the status word
GLS_frm_rx_CONTROLS = o_status[0] o_status[32:21]
GLS_frm_rx_MODULE   = gls_frm_rx
# The unit tests that run beyond a superframe would take hours on the netlist.
GLS_frm_rx_TESTS    = test_search_past_reset test_false_markers test_single_lock

.PHONY: gls gls-unit gls-top

gls: gls-unit gls-top

gls-unit: venv sim-check
	@failed=; for u in $(GLS_UNITS); do \
	  $(MAKE) --no-print-directory gls-unit-$$u || failed="$$failed $$u"; done; \
	for u in $(GLS_UNITS); do cat $(GLS_DIR)/$$u/result.txt 2>/dev/null || echo "gls $$u: no result"; done; \
	[ -z "$$failed" ] || { echo "gls failed:$$failed"; exit 1; }

# The unit netlist at layout size, or the pnr netlist of the same size. A
# reduced size is synthesized flat, as make pnr does: the modules that full
# size keeps whole would triple the flip netlist at four banks.
$(GLS_DIR)/%/netlist.v: syn/pnr/asb_%.f $$(call synth_sources,asb_$$*) syn/asb_unit.sdc syn/asb_synth.sdc
	@mkdir -p $(@D); rm -f $@; start=$$(date +%s); \
	pnr=$(BUILD_DIR)/pnr/asb_$*/netlist.v; full=$(SYNTH_DIR)/asb_$*/netlist.v; \
	if [ "$(strip $(call gls_params,$*))" = "$(strip $(call gls_layout_params,$*))" ] && [ -f $$pnr ] \
	   && [ -z "$$(find $^ -newer $$pnr)" ]; then cp $$pnr $(@D)/partial.v; echo "gls $*: netlist of make pnr-asb_$*"; \
	elif [ -z "$(strip $(call gls_params,$*))" ] && [ -f $$full ] && [ -z "$$(find $^ -newer $$full)" ]; then \
	  cp $$full $(@D)/partial.v; echo "gls $*: netlist of make synth"; \
	else \
	  { grep -v '^-G' syn/pnr/asb_$*.f; for g in $(call gls_params,$*); do echo $$g; done; } > $(@D)/sources.f; \
	  $(GATESYN) --top asb_$* $(SYNTH_OPTS) $(if $(strip $(call gls_params,$*)),,$(call synth_keep,asb_$*)) \
	    --sdc syn/asb_unit.sdc \
	    -o $(@D)/partial.v -f $(@D)/sources.f \
	    > $(@D)/synth.log 2>&1 || { tail -n 20 $(@D)/synth.log; exit 1; }; \
	  echo "gls $*: synthesized at $(or $(call gls_params,$*),full size) in $$(( $$(date +%s) - start )) s"; \
	  grep -h 'FLOW-040' $(@D)/synth.log; \
	fi; \
	decl=$$(for g in $(call gls_params,$*); do g=$${g#-G}; echo "parameter $${g%%=*} = $${g#*=}"; done | paste -sd, -); \
	if [ -n "$$decl" ]; then sed -i "s/^module asb_$*(/module asb_$* #($$decl) (/" $(@D)/partial.v; fi; \
	mv $(@D)/partial.v $@

# the one-channel aligner beside the four-channel one, each under its own name
$(GLS_DIR)/frm_rx/netlist_one.v: syn/pnr/asb_frm_rx.f $(call synth_sources,asb_frm_rx) syn/asb_unit.sdc syn/asb_synth.sdc
	@mkdir -p $(@D); rm -f $@; start=$$(date +%s); \
	{ grep -v '^-G' syn/pnr/asb_frm_rx.f; echo -GNUM_CH=1; } > $(@D)/sources_one.f; \
	$(GATESYN) --top asb_frm_rx $(SYNTH_OPTS) --sdc syn/asb_unit.sdc \
	  -o $(@D)/partial_one.v -f $(@D)/sources_one.f \
	  > $(@D)/synth_one.log 2>&1 || { tail -n 20 $(@D)/synth_one.log; exit 1; }; \
	echo "gls frm_rx: synthesized at -GNUM_CH=1 in $$(( $$(date +%s) - start )) s"; \
	grep -h 'FLOW-040' $(@D)/synth_one.log; \
	mv $(@D)/partial_one.v $@

$(GLS_DIR)/frm_rx/sizes.v: $(GLS_DIR)/frm_rx/netlist.v $(GLS_DIR)/frm_rx/netlist_one.v
	@{ sed 's/^module asb_frm_rx\b/module asb_frm_rx_four/' $<; \
	  sed 's/^module asb_frm_rx\b/module asb_frm_rx_one/' $(@D)/netlist_one.v; } > $@.partial; \
	dup=$$(grep -h '^module ' $@.partial | sed -E 's/^module ([A-Za-z0-9_$$]+).*/\1/' | sort | uniq -d); \
	[ -z "$$dup" ] || { echo "gls frm_rx: modules defined in both netlists: $$dup"; exit 1; }; \
	grep -q '^module asb_frm_rx_four\b' $@.partial && grep -q '^module asb_frm_rx_one\b' $@.partial \
	  || { echo "gls frm_rx: a netlist lacks its module asb_frm_rx"; exit 1; }; \
	mv $@.partial $@

gls-unit-%: venv sim-check
	@d=$(GLS_DIR)/$*; rm -f $$d/result.txt; \
	if [ -n "$(GLS_$*_REFUSE)" ]; then mkdir -p $$d; \
	  echo "gls $*: not run, $(GLS_$*_REFUSE)" | tee $$d/result.txt; exit 1; fi; \
	$(MAKE) --no-print-directory $(call gls_netlist,$*) || { echo "gls $*: FAILED, no netlist" | tee $$d/result.txt; exit 1; }; \
	$(or $(GLS_$*_PRE),true); \
	rm -rf $$d/run $$d/results.xml; mkdir -p $$d/run; start=$$(date +%s); \
	( cd $$d/run && $(GLS_ENV) $(GLS_$*_ENV) \
	  COCOTB_TEST_MODULES=gls_reset,$(or $(GLS_$*_MODULE),test_$*) COCOTB_TOPLEVEL=$(call gls_top,$*) \
	  COCOTB_RESULTS_FILE=$(CURDIR)/$$d/results.xml \
	  GLS_CLOCKS="$(or $(GLS_$*_CLOCKS),i_clk=2500)" GLS_RESETS="$(or $(GLS_$*_RESETS),i_rst_n)" \
	  GLS_IDLE="$(GLS_$*_IDLE)" GLS_CONTROLS="$(GLS_$*_CONTROLS)" \
	  $(if $(GLS_$*_TESTS),COCOTB_TEST_FILTER='\.(reset_from_x|$(subst $(eval) ,|,$(strip $(GLS_$*_TESTS))))$$') \
	  PYTHONPATH=$(CURDIR)/dv/gls:$(CURDIR)/dv/unit/$*:$(PYTHONPATH) \
	  timeout $(GLS_TIMEOUT) $(POPPY) sim --timescale 1ns/1ps -nospecify --threads $(THREADS) \
	    -vpi $$($(GLS_PY) -m cocotb_tools.config --lib-name-path vpi icarus) \
	    $(call gls_sim_params,$*) $(GLS_CELLS) $(CURDIR)/$(call gls_netlist,$*) \
	    $(foreach f,$(GLS_$*_TB),$(if $(filter -F,$(f)),-F,$(CURDIR)/$(f))) \
	    --top $(call gls_top,$*) ) > $$d/sim.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if $(VPY) -c "import sys; sys.path.insert(0, 'dv'); from asb_paths import check_results; \
	  check_results('$$d/results.xml', 'gls $*')" > $$d/check.log 2>&1 \
	  && { [ -z "$(GLS_$*_TESTS)" ] || [ $$(grep -o '<testcase' $$d/results.xml | wc -l) = $(words reset_from_x $(GLS_$*_TESTS)) ] \
	       || { echo "gls $*: $$(grep -o '<testcase' $$d/results.xml | wc -l) tests ran of $(words reset_from_x $(GLS_$*_TESTS)) named" > $$d/check.log; false; }; }; then \
	  echo "gls $*: passed in $$secs s, $$(grep -o '<testcase' $$d/results.xml | wc -l) tests" | tee $$d/result.txt; \
	else tail -n 5 $$d/check.log; \
	  echo "gls $*: FAILED in $$secs s, simulator exit $$rc" | tee $$d/result.txt; exit 1; fi

# The netlist of make synth, reset from X, control outputs watched. Poppy
# took 7 to 9 kB a cell on the unit netlists (3.4 GB for the two aligner
# netlists of 384,000 cells), so a larger netlist than GLS_TOP_MAX_CELLS is
# refused before it can exhaust the memory of the machine.
GLS_TOP_MAX_CELLS ?= 1000000

gls-top: sim-check
	@net=$(SYNTH_JOINED); d=$(GLS_DIR)/$(TOP); \
	test -f $$net || { echo "gls $(TOP): no joined netlist, run make synth first"; exit 1; }; \
	cells=0; for u in $(TOP_UNITS); do \
	  n=$$(awk '$$1 == "cells" { print $$2; exit }' $(SYNTH_DIR)/$$u/timing 2>/dev/null); \
	  [ -n "$$n" ] || { echo "gls $(TOP): no cell count of $$u"; exit 1; }; cells=$$(( cells + n )); done; \
	[ $$cells -le $(GLS_TOP_MAX_CELLS) ] || { echo "gls $(TOP): not run, the units of the joined netlist have $$cells cells," \
	  "some $$(( cells * 8 / 1000000 )) GB in the simulator at 8 kB a cell (GLS_TOP_MAX_CELLS $(GLS_TOP_MAX_CELLS))"; exit 1; }; \
	rm -rf $$d; mkdir -p $$d; start=$$(date +%s); rc=0; \
	timeout $(GLS_TIMEOUT) $(POPPY) sim --timescale 1ns/1ps -nospecify --threads $(THREADS) $(GLS_CELLS) \
	  -F rtl/asb_sim_models.f $$net dv/gls/tb_top_reset.sv --top tb_top_reset > $$d/sim.log 2>&1 || rc=$$?; \
	tail -n 12 $$d/sim.log; \
	echo "gls $(TOP): exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -q 'all control outputs known' $$d/sim.log && [ $$rc = 0 ]
