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

export PYTHONPATH := $(CURDIR)/dv/model:$(CURDIR)/dv
export PIP_CACHE_DIR := $(CURDIR)/$(BUILD_DIR)/pip-cache

.PHONY: ci lint test elab coverage formal mutants synth pnr test-long venv clean

# per-landing checks
ci: lint test elab

venv: $(VENV)/.stamp

$(VENV)/.stamp: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --upgrade pip
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on every shipped build
# -----------------------------------------------------------------------------
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b: verilator"; \
	  verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt \
	    -F rtl/asb_sim_models.f -F rtl/asb_$$b.f; \
	  echo "lint $$b: slang"; \
	  slang --quiet --top $(TOP) -F rtl/asb_sim_models.f -F rtl/asb_$$b.f; \
	done

# -----------------------------------------------------------------------------
# Tests: unit, model and top level
# -----------------------------------------------------------------------------
test: venv
	ASB_TOP_BLOCKS=$(TOP_BLOCKS) $(VPY) -m pytest -q -p no:cacheprovider dv

test-long: venv
	ASB_TOP_BLOCKS=$(LONG_BLOCKS) ASB_LONG=1 $(VPY) -m pytest -q -p no:cacheprovider dv/top

clean:
	rm -rf $(BUILD_DIR)

include dv/linecov/coverage.mk
include tools/tools.mk
