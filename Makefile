# =============================================================================
# Makefile : build, lint and test entry points
# =============================================================================

BUILDS      := default no_chase single no_hist
TOP         := asb_top
PYTHON      ?= python3
VENV        := .venv
VPY         := $(VENV)/bin/python
BUILD_DIR   := build
CORES       := $(shell nproc)
TOP_BLOCKS  ?= 12
LONG_BLOCKS ?= 300
JOBS        ?= $(CORES)
# Each run of test-long is a cocotb run and its replay, two processes, so it
# takes half the cores, from one to four. A 300-block run of four channels
# peaks at about 3.6 GB.
LONG_JOBS   ?= $(shell n=$$(( $(CORES) / 2 )); echo $$(( n < 1 ? 1 : (n > 4 ? 4 : n) )))
TEST_DIRS   ?= dv
TEST_ARGS   ?=
TEST_TIMES  := $(BUILD_DIR)/test-times.txt

export PYTHONPATH := $(CURDIR)/dv/model:$(CURDIR)/dv
export PIP_CACHE_DIR := $(CURDIR)/$(BUILD_DIR)/pip-cache

.PHONY: ci lint test elab coverage formal mutants synth pnr test-long venv clean

# -----------------------------------------------------------------------------
# Per-landing checks
# -----------------------------------------------------------------------------
# The steps share no build folder, so they run as parallel jobs, at most
# CI_LANES at a time, each with JOBS workers of its own. A step's output goes
# to build/ci/STEP.log and is shown when the step ends, with its wall and CPU
# seconds.
#
# Two lanes suit four cores or more: the test step runs in one, and the
# coverage run and the shorter steps behind it in the other. On two cores a
# second lane only shares the same cores and doubles the builds held in
# memory, so the steps run one after another there.
CI_STEPS := test coverage mutants lint formal elab
CI_LANES ?= $(if $(filter 1 2 3,$(CORES)),1,2)
CI_RUNS  := $(addprefix ci-,$(CI_STEPS))

.PHONY: $(CI_RUNS)

ci: venv
	@mkdir -p $(BUILD_DIR)/ci
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory --output-sync=target -k -j $(CI_LANES) $(CI_RUNS); rc=$$?; \
	 echo "ci: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS), CI_LANES=$(CI_LANES) on $(CORES) cores"; \
	 exit $$rc

# Each step gets a make of its own, without the jobserver of this one. The
# shell's own times give the CPU seconds of the step's processes.
$(CI_RUNS): ci-%:
	@start=$$(date +%s); \
	 MAKEFLAGS= $(MAKE) --no-print-directory JOBS=$(JOBS) $* > $(BUILD_DIR)/ci/$*.log 2>&1; rc=$$?; \
	 times > $(BUILD_DIR)/ci/$*.times; \
	 cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, t, "m"); s += t[1] * 60 + t[2] } } \
	             END { printf "%.0f", s }' $(BUILD_DIR)/ci/$*.times); \
	 cat $(BUILD_DIR)/ci/$*.log; \
	 echo "ci $*: exit $$rc after $$(( $$(date +%s) - start )) s, $$cpu s CPU"; \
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
# Tests of one unit stay in one worker (dv/conftest.py), top-level tests
# spread. Each test adds its wall and CPU seconds to build/test-times.txt, and
# a whole run ends with the cover point counts of its top-level runs.
TOP_RUNS = $(addprefix $(BUILD_DIR)/top/runs/,$(BUILDS))

test: venv
	@mkdir -p $(BUILD_DIR) && rm -f $(TEST_TIMES)
	@for folder in $(TOP_RUNS); do find $$folder -name cover_points.txt -delete 2>/dev/null; done; true
	ASB_TOP_BLOCKS=$(TOP_BLOCKS) ASB_TIMES=$(CURDIR)/$(TEST_TIMES) $(VPY) -m pytest -q -p no:cacheprovider \
	  -n $(JOBS) --dist loadgroup --durations=40 $(TEST_ARGS) $(TEST_DIRS)
	@awk '{ wall += $$1; cpu += $$2 } END { printf "test: %d tests, %.0f s of test time, %.0f s CPU\n", NR, wall, cpu }' \
	  $(TEST_TIMES)
	$(if $(TEST_ARGS),,$(VPY) dv/linecov/points.py --testplan doc/testplan.rst $(POINTS_KNOWN) $(TOP_RUNS))

# cover points that no run of make test reaches, each with its known issue
# (tolerated miss: K79)
POINTS_KNOWN := --known tolerated_miss

# The runs of the targets take LONG_BLOCKS, the others TOP_BLOCKS, and every
# top-level run is replayed with the assertions (dv/top/test_top.py).
LONG_RUNS = $(addprefix $(BUILD_DIR)/top/runs/,$(addsuffix _run,$(BUILDS)))

test-long: venv
	@mkdir -p $(BUILD_DIR) && rm -f $(BUILD_DIR)/test-long-times.txt
	@for folder in $(LONG_RUNS); do find $$folder -name cover_points.txt -delete 2>/dev/null; done; true
	ASB_TOP_BLOCKS=$(LONG_BLOCKS) ASB_SHORT_BLOCKS=$(TOP_BLOCKS) ASB_LONG=1 \
	  ASB_TIMES=$(CURDIR)/$(BUILD_DIR)/test-long-times.txt $(VPY) -m pytest -p no:cacheprovider \
	  -n $(LONG_JOBS) --dist loadgroup -v -rA --durations=0 dv/top dv/inv dv/model/tests dv/pas/top
	$(VPY) dv/linecov/points.py --testplan doc/testplan.rst --no-rule $(LONG_RUNS)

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
