# =============================================================================
# coverage.mk : line, branch and cover point figures of unit and top tests
# =============================================================================

COVER_UNITS  ?= demap chase frm_rx bch_pool syn egress csr flip sched tx
# The instrumented top-level build does not finish within the time of the
# per-landing checks, so the top-level runs and the cover points are left out
# of make coverage and run only when COVER_TOPS names builds.
COVER_TOPS   ?=
COVER_MIN    := 90
COVER_TAG    ?= coverage
COVER_DIR    := $(BUILD_DIR)/$(COVER_TAG)
COVER_RUNS   := $(addprefix coverage-,$(COVER_UNITS)) $(addprefix coverage-top-,$(COVER_TOPS))
COVER_REPORT  = $(VPY) dv/linecov/report.py --units "$(COVER_UNITS)$(if $(COVER_TOPS), top)" \
                  --min $(COVER_MIN) --build $(COVER_DIR)$(if $(COVER_TOPS), --testplan doc/testplan.rst)

.PHONY: coverage coverage-report $(COVER_RUNS)

# the runs in parallel, then one report over all of them
coverage: venv
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory --output-sync=target -k -j $(JOBS) $(COVER_RUNS); rc=$$?; \
	 echo "coverage runs: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	 [ $$rc -eq 0 ] || { echo "coverage: a run failed"; exit 1; }
	$(COVER_REPORT)

# merge and check the data already in the build folder
coverage-report: venv
	$(COVER_REPORT)

# -----------------------------------------------------------------------------
# Instrumented runs, in builds of their own
# -----------------------------------------------------------------------------
# Old data is removed first because the report merges every file it finds.
# The builds themselves are kept, so a second run only rebuilds what changed.
COVER_ENV = ASB_COVERAGE=1 ASB_BUILD_TAG=$(COVER_TAG) ASB_TOP_BLOCKS=$(TOP_BLOCKS)

$(addprefix coverage-,$(COVER_UNITS)): coverage-%: venv
	@mkdir -p $(COVER_DIR)/$*
	@find $(COVER_DIR)/$* -name 'coverage*.dat' -delete
	@start=$$(date +%s); \
	 $(COVER_ENV) $(VPY) -m pytest -q -p no:cacheprovider dv/unit/$* > $(COVER_DIR)/$*.log 2>&1; rc=$$?; \
	 tail -n 1 $(COVER_DIR)/$*.log; \
	 echo "coverage $*: $$(( $$(date +%s) - start )) s"; \
	 [ $$rc -eq 0 ] || { tail -n 30 $(COVER_DIR)/$*.log; exit 1; }

# The top-level tests of make test, on one instrumented build per variant
# that every test of the variant reuses.
$(addprefix coverage-top-,$(COVER_TOPS)): coverage-top-%: venv
	@mkdir -p $(COVER_DIR)/top
	@find $(COVER_DIR)/top/runs/$* -name 'coverage*.dat' -delete 2>/dev/null || true
	@start=$$(date +%s); \
	 $(COVER_ENV) ASB_BUILD=$* $(VPY) -m pytest -q -p no:cacheprovider -n $(JOBS) dv/top/test_top.py \
	   > $(COVER_DIR)/top-$*.log 2>&1; rc=$$?; \
	 tail -n 1 $(COVER_DIR)/top-$*.log; \
	 echo "coverage top $*: $$(( $$(date +%s) - start )) s"; \
	 [ $$rc -eq 0 ] || { tail -n 30 $(COVER_DIR)/top-$*.log; exit 1; }
