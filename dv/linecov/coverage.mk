# =============================================================================
# coverage.mk : line and branch coverage of the unit testbenches
# =============================================================================

COVER_UNITS  ?= demap chase frm_rx bch_pool syn egress csr flip sched tx
COVER_MIN    := 90
COVER_TAG    ?= coverage
COVER_DIR    := $(BUILD_DIR)/$(COVER_TAG)
COVER_RUNS   := $(addprefix coverage-,$(COVER_UNITS))
COVER_REPORT  = $(VPY) dv/linecov/report.py --units "$(COVER_UNITS)" --min $(COVER_MIN) \
                  --build $(COVER_DIR)

.PHONY: coverage coverage-report $(COVER_RUNS)

# one unit at a time, each build with up to four jobs
.NOTPARALLEL: coverage

coverage: $(COVER_RUNS)
	$(COVER_REPORT)

# merge and check the data already in the build folder
coverage-report: venv
	$(COVER_REPORT)

# -----------------------------------------------------------------------------
# Instrumented test runs, in builds of their own
# -----------------------------------------------------------------------------
# Old data is removed first because the report merges every file it finds.
$(COVER_RUNS): coverage-%: venv
	@mkdir -p $(COVER_DIR)/$*
	@find $(COVER_DIR)/$* -name 'coverage*.dat' -delete
	ASB_COVERAGE=1 ASB_BUILD_TAG=$(COVER_TAG) ASB_TOP_BLOCKS=$(TOP_BLOCKS) \
	  $(VPY) -m pytest -q -p no:cacheprovider $(if $(filter top,$*),dv/top,dv/unit/$*)
