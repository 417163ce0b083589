# =============================================================================
# coverage.mk : line, branch and cover point figures of unit and top tests
# =============================================================================

COVER_UNITS       ?= demap chase frm_rx bch_pool syn egress csr flip sched tx
COVER_TOP_BUILDS  ?= default no_chase single no_hist
# The top-level runs do not fit the time of the per-landing checks, so make
# coverage leaves them out and make coverage-top adds them.
COVER_TOPS        ?=
COVER_MIN         := 90
COVER_TAG         ?= coverage
COVER_DIR         := $(BUILD_DIR)/$(COVER_TAG)
COVER_UNIT_RUNS   := $(addprefix coverage-,$(COVER_UNITS))
COVER_RUNS        := $(COVER_UNIT_RUNS) $(addprefix coverage-top-,$(COVER_TOPS))
COVER_REPORT       = $(VPY) dv/linecov/report.py --units "$(COVER_UNITS)$(if $(COVER_TOPS), top)" \
                       --min $(COVER_MIN) --build $(COVER_DIR)$(if $(COVER_TOPS), --testplan doc/testplan.rst)

.PHONY: coverage coverage-top coverage-report $(COVER_RUNS)

# -----------------------------------------------------------------------------
# Per-landing check: the unit testbenches
# -----------------------------------------------------------------------------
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
# Release check: unit and top-level tests merged, with the cover points
# -----------------------------------------------------------------------------
# The steps run one after another so that at most JOBS processes run at once.
# An instrumented build of the top takes about 4 GB to verilate, so the
# variants are built one at a time, each compiling JOBS files in parallel.
coverage-top: venv
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory --output-sync=target -k -j $(JOBS) $(COVER_UNIT_RUNS); rc=$$?; \
	 echo "coverage-top unit runs: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	 [ $$rc -eq 0 ] || { echo "coverage-top: a unit run failed"; exit 1; }
	@for build in $(COVER_TOP_BUILDS); do \
	   $(MAKE) --no-print-directory coverage-top-$$build COVER_TOPS=$$build || exit 1; \
	 done
	$(MAKE) --no-print-directory coverage-report COVER_TOPS="$(COVER_TOP_BUILDS)"

# -----------------------------------------------------------------------------
# Instrumented runs, in builds of their own
# -----------------------------------------------------------------------------
# Old data is removed first because the report merges every file it finds.
# The builds themselves are kept, so a second run only rebuilds what changed.
# The invariant checkers index generate blocks (g_ch[c]), which cocotb does
# not see as arrays in the instrumented build, so ASB_INV=0 turns them off
# there. make test runs them.
COVER_ENV = ASB_COVERAGE=1 ASB_BUILD_TAG=$(COVER_TAG) ASB_TOP_BLOCKS=$(TOP_BLOCKS) \
            ASB_COVER_JOBS=$(JOBS) ASB_INV=0

$(COVER_UNIT_RUNS): coverage-%: venv
	@mkdir -p $(COVER_DIR)/$*
	@find $(COVER_DIR)/$* -name 'coverage*.dat' -delete
	@start=$$(date +%s); \
	 $(COVER_ENV) $(VPY) -m pytest -q -p no:cacheprovider dv/unit/$* > $(COVER_DIR)/$*.log 2>&1; rc=$$?; \
	 tail -n 1 $(COVER_DIR)/$*.log; \
	 echo "coverage $*: $$(( $$(date +%s) - start )) s"; \
	 [ $$rc -eq 0 ] || { tail -n 30 $(COVER_DIR)/$*.log; exit 1; }

# One instrumented build per variant, then the top-level tests of make test
# for that variant, which all reuse it.
$(addprefix coverage-top-,$(COVER_TOPS)): coverage-top-%: venv
	@mkdir -p $(COVER_DIR)/top
	@find $(COVER_DIR)/top/runs/$* -name 'coverage*.dat' -delete 2>/dev/null || true
	@start=$$(date +%s); \
	 $(COVER_ENV) $(VPY) dv/linecov/build_top.py $* > $(COVER_DIR)/top-$*-build.log 2>&1; rc=$$?; \
	 echo "coverage top $* build: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	 [ $$rc -eq 0 ] || { tail -n 30 $(COVER_DIR)/top-$*-build.log; exit 1; }
	@start=$$(date +%s); \
	 $(COVER_ENV) ASB_BUILD=$* $(VPY) -m pytest -q -p no:cacheprovider -n $(JOBS) dv/top/test_top.py \
	   > $(COVER_DIR)/top-$*.log 2>&1; rc=$$?; \
	 tail -n 1 $(COVER_DIR)/top-$*.log; \
	 echo "coverage top $* runs: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	 [ $$rc -eq 0 ] || { tail -n 30 $(COVER_DIR)/top-$*.log; exit 1; }
