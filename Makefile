# =============================================================================
# Makefile : build, lint and test entry points
# =============================================================================

BUILDS      := default no_chase single no_hist
TOP         := asb_top
PYTHON      ?= python3
VENV        := .venv
VPY         := $(VENV)/bin/python
BUILD_DIR   := build
TOP_BLOCKS  ?= 12
LONG_BLOCKS ?= 300
JOBS        ?= $(shell nproc)
# a 300-block run of four channels peaks at about 3.6 GB
LONG_JOBS   ?= 4
TEST_ARGS   ?=

export PYTHONPATH := $(CURDIR)/dv/model:$(CURDIR)/dv
export PIP_CACHE_DIR := $(CURDIR)/$(BUILD_DIR)/pip-cache

.PHONY: ci lint test elab coverage formal mutants synth pnr test-long venv clean

# -----------------------------------------------------------------------------
# Per-landing checks
# -----------------------------------------------------------------------------
# The steps share no build folder, so they run as parallel jobs, at most
# CI_LANES at a time, each with JOBS workers of its own. A step's output goes
# to build/ci/STEP.log and is shown when the step ends. Two lanes keep the
# test and coverage builds within the memory of a 24 GB machine.
#
# The test step and the chain of the other steps behind the coverage run take
# about as long, so every step runs at the same CPU priority. The fault runs
# follow the coverage run, so that the steps still waiting when the test step
# ends are the short ones.
CI_STEPS := test coverage mutants lint formal elab
CI_LANES ?= 2
CI_RUNS  := $(addprefix ci-,$(CI_STEPS))

.PHONY: $(CI_RUNS)

ci: venv
	@mkdir -p $(BUILD_DIR)/ci
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory --output-sync=target -k -j $(CI_LANES) $(CI_RUNS); rc=$$?; \
	 echo "ci: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS), CI_LANES=$(CI_LANES)"; \
	 exit $$rc

# Each step gets a make of its own, without the jobserver of this one.
$(CI_RUNS): ci-%:
	@start=$$(date +%s); \
	 MAKEFLAGS= $(MAKE) --no-print-directory JOBS=$(JOBS) $* > $(BUILD_DIR)/ci/$*.log 2>&1; rc=$$?; \
	 cat $(BUILD_DIR)/ci/$*.log; \
	 echo "ci $*: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	 exit $$rc

venv: $(VENV)/.stamp

$(VENV)/.stamp: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --upgrade pip
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on every shipped build, the builds in parallel
# -----------------------------------------------------------------------------
LINT_RUNS := $(addprefix lint-,$(BUILDS))

.PHONY: $(LINT_RUNS) lint-pas

lint:
	@$(MAKE) --no-print-directory --output-sync=target -j $(JOBS) $(LINT_RUNS) lint-pas

$(LINT_RUNS): lint-%:
	@echo "lint $*: verilator"
	@verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt \
	  -F rtl/asb_sim_models.f -F rtl/asb_$*.f
	@echo "lint $*: slang"
	@slang --quiet --top $(TOP) -F rtl/asb_sim_models.f -F rtl/asb_$*.f

# Assabet-PAS at its default size and at its layout size, and its generated
# table against its generator
PAS_TOP         := asb_pas_top
PAS_LINT_SIZES  := default layout
PAS_SIZE_default :=
PAS_SIZE_layout  := -GN=16 -GGROUP_BITS=80

lint-pas:
	@echo "lint pas: generated tables"
	@$(PYTHON) scripts/pas_tables.py --check
	@$(foreach z,$(PAS_LINT_SIZES),echo "lint pas $(z): verilator"; \
	  verilator --lint-only -Wall --top-module $(PAS_TOP) $(PAS_SIZE_$(z)) rtl/lint/waivers_pas.vlt \
	    -F rtl/asb_sim_models.f -F rtl/pas/asb_pas.f || exit 1; \
	  echo "lint pas $(z): slang"; \
	  slang --quiet --top $(PAS_TOP) $(PAS_SIZE_$(z)) -F rtl/asb_sim_models.f -F rtl/pas/asb_pas.f || exit 1;)

# -----------------------------------------------------------------------------
# Tests: unit, model and top level
# -----------------------------------------------------------------------------
# Tests of one unit stay in one worker (dv/conftest.py), top-level tests spread.
test: venv
	ASB_TOP_BLOCKS=$(TOP_BLOCKS) $(VPY) -m pytest -q -p no:cacheprovider -n $(JOBS) --dist loadgroup $(TEST_ARGS) dv

test-long: venv
	ASB_TOP_BLOCKS=$(LONG_BLOCKS) ASB_LONG=1 $(VPY) -m pytest -q -p no:cacheprovider \
	  -n $(LONG_JOBS) --dist loadgroup dv/top dv/inv dv/model/tests dv/pas/top

# -----------------------------------------------------------------------------
# Fault injection: drawn one-line faults, each on its own copy of rtl/
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= demap chase frm_rx bch_pool syn blk_mem flip flip_adm flip_tog flip_syn flip_merge \
                pas_match pas_dematch pas_tx_in pas_tx_out pas_rx_in pas_rx_out pas_csr \
                sched egress csr tx
# units still to be drawn, five faults each; the new rows are committed
# before they are run
DRAW_UNITS   ?= blk_mem syn flip_adm flip_tog flip_syn flip_merge

.PHONY: mutants-draw

mutants: venv
	$(VPY) scripts/mutants.py run --jobs $(JOBS) --units $(MUTANT_UNITS)

mutants-draw: venv
	$(VPY) scripts/mutants.py draw --upto 5 --units $(DRAW_UNITS)

# -----------------------------------------------------------------------------
# Formatting of the RTL, kept out of ci
# -----------------------------------------------------------------------------
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FILES   := $(wildcard rtl/*.sv rtl/lib/*.sv rtl/pas/asb_pas_[!b]*.sv)
FORMAT_OPTS    := --column_limit=120 --port_declarations_indentation=indent --named_port_indentation=indent \
                  --named_parameter_indentation=indent --formal_parameters_indentation=indent \
                  --compact_indexing_and_selections=false

.PHONY: format format-check format-tool

format-tool:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "missing tool: $(VERIBLE_FORMAT)"; exit 1; }
	@test -n "$(FORMAT_FILES)" || { echo "format: no files under rtl/"; exit 1; }

format: format-tool
	$(VERIBLE_FORMAT) $(FORMAT_OPTS) --inplace $(FORMAT_FILES)

# Each file is formatted into a temporary folder and compared with its source.
format-check: format-tool
	@tmp=$$(mktemp -d); rc=0; \
	 for f in $(FORMAT_FILES); do \
	   mkdir -p $$tmp/$$(dirname $$f); \
	   if ! $(VERIBLE_FORMAT) $(FORMAT_OPTS) $$f > $$tmp/$$f; then echo "format-check: $$f not parsed"; rc=1; \
	   elif ! cmp -s $$f $$tmp/$$f; then echo "$$f"; rc=1; fi; \
	 done; \
	 rm -rf $$tmp; \
	 if [ $$rc -eq 0 ]; then echo "format-check: $(words $(FORMAT_FILES)) files unchanged"; \
	 else echo "format-check: files above differ from the formatter's output"; fi; \
	 exit $$rc

clean:
	rm -rf $(BUILD_DIR)

include dv/linecov/coverage.mk
include tools/sim.mk
include tools/tools.mk
include formal/formal.mk
