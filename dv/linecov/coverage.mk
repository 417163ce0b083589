# =============================================================================
# coverage.mk : line, branch and cover point figures of unit and top tests
# =============================================================================

COVER_UNITS       ?= demap chase frm_rx bch_pool syn egress csr flip sched tx
# The instrumented four-channel builds do not finish compiling, so only the
# single-channel build runs the top-level tests with line coverage. The cover
# points of every build are counted by make test.
COVER_TOP_BUILDS  ?= single
# The top-level runs do not fit the time of the per-landing checks, so make
# coverage leaves them out and make coverage-top adds them. COVER_TOPS names
# the builds whose top-level runs the report merges.
COVER_TOPS        ?=
COVER_MIN         := 90
COVER_TAG         ?= coverage
COVER_DIR         := $(BUILD_DIR)/$(COVER_TAG)
COVER_UNIT_RUNS   := $(addprefix coverage-,$(COVER_UNITS))
COVER_RUNS        := $(COVER_UNIT_RUNS)
COVER_REPORT       = $(VPY) dv/linecov/report.py --units "$(COVER_UNITS)$(if $(COVER_TOPS), top)" \
                       --min $(COVER_MIN) --build $(COVER_DIR) \
                       $(if $(COVER_TOPS),--testplan doc/testplan.rst --no-point-rule --tops "$(COVER_TOPS)")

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
# The unit runs come first. The instrumented top builds follow,
# COVER_BUILD_LANES at a time, each compiling COVER_BUILD_JOBS files at once.
# The top-level tests of every build then run in one pass of JOBS workers, the
# longest first, each reusing its build's model. A failed step does not stop
# the later ones, so that the report shows all that ran, and the target fails
# at the end.
COVER_BUILD_LANES ?= 1
COVER_BUILD_JOBS  ?= $(JOBS)
COVER_BUILDS       = $(addprefix coverage-build-,$(COVER_TOP_BUILDS))
COVER_TOP_SELECT   = $(if $(filter-out $(COVER_TOP_BUILDS),$(BUILDS)),-k "$(subst $(space), or ,$(addsuffix -,$(COVER_TOP_BUILDS)))")
space             := $(subst ,, )

.PHONY: $(addprefix coverage-build-,$(BUILDS))

coverage-top: venv
	@failed=; start=$$(date +%s); \
	 $(MAKE) --no-print-directory --output-sync=target -k -j $(JOBS) $(COVER_UNIT_RUNS) || failed="$$failed units"; \
	 echo "coverage-top unit runs: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	 start=$$(date +%s); \
	 $(MAKE) --no-print-directory --output-sync=target -k -j $(COVER_BUILD_LANES) $(COVER_BUILDS) || failed="$$failed builds"; \
	 echo "coverage-top builds: $$(( $$(date +%s) - start )) s with $(COVER_BUILD_LANES) at a time"; \
	 $(MAKE) --no-print-directory coverage-top-runs || failed="$$failed top-level-runs"; \
	 $(MAKE) --no-print-directory coverage-report COVER_TOPS="$(COVER_TOP_BUILDS)" || failed="$$failed report"; \
	 [ -z "$$failed" ] || { echo "coverage-top: FAILED:$$failed"; exit 1; }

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

# Tests of a unit that build into folders of their own run side by side,
# COVER_SIDE_<unit> at a time and never more than JOBS. The flip unit's four
# tests share the builds of its two channel counts, so the test named by
# COVER_FIRST_flip builds them alone first, and the other three then find
# them current and only run.
lesser             = $(shell echo $$(( $(1) < $(2) ? $(1) : $(2) )))
COVER_SIDE_syn    := $(call lesser,2,$(JOBS))
COVER_SIDE_tx     := $(call lesser,3,$(JOBS))
COVER_SIDE_flip   := $(call lesser,3,$(JOBS))
COVER_FIRST_flip  := dv/unit/flip/test_flip.py::test_flip_evt_assertion
COVER_PYTEST       = $(COVER_ENV) $(VPY) -m pytest -q -p no:cacheprovider

$(COVER_UNIT_RUNS): coverage-%: venv
	@mkdir -p $(COVER_DIR)/$*
	@find $(COVER_DIR)/$* -name 'coverage*.dat' -delete
	@start=$$(date +%s); \
	 { $(if $(COVER_FIRST_$*),$(COVER_PYTEST) $(COVER_FIRST_$*) && ) \
	   $(COVER_PYTEST) $(if $(COVER_SIDE_$*),-n $(COVER_SIDE_$*) --dist load) \
	     $(if $(COVER_FIRST_$*),--deselect $(COVER_FIRST_$*)) dv/unit/$*; \
	 } > $(COVER_DIR)/$*.log 2>&1; rc=$$?; \
	 tail -n 1 $(COVER_DIR)/$*.log; \
	 echo "coverage $*: $$(( $$(date +%s) - start )) s"; \
	 [ $$rc -eq 0 ] || { tail -n 30 $(COVER_DIR)/$*.log; exit 1; }

# One instrumented build per variant, which every top-level test of that
# variant reuses.
$(addprefix coverage-build-,$(BUILDS)): coverage-build-%: venv
	@mkdir -p $(COVER_DIR)
	@start=$$(date +%s); \
	 $(COVER_ENV) ASB_COVER_JOBS=$(COVER_BUILD_JOBS) $(VPY) dv/linecov/build_top.py $* \
	   > $(COVER_DIR)/top-$*-build.log 2>&1; rc=$$?; \
	 echo "coverage top $* build: $$(( $$(date +%s) - start )) s with $(COVER_BUILD_JOBS) compile jobs"; \
	 [ $$rc -eq 0 ] || { tail -n 30 $(COVER_DIR)/top-$*-build.log; exit 1; }

# The top-level tests of make test on each build of COVER_TOP_BUILDS
.PHONY: coverage-top-runs

coverage-top-runs: venv
	@mkdir -p $(COVER_DIR)/top
	@for build in $(COVER_TOP_BUILDS); do \
	   find $(COVER_DIR)/top/runs/$$build -name 'coverage*.dat' -delete 2>/dev/null; \
	 done; true
	@start=$$(date +%s); \
	 $(COVER_ENV) $(VPY) -m pytest -q -p no:cacheprovider -n $(JOBS) --dist loadgroup \
	   dv/top/test_top.py $(COVER_TOP_SELECT) > $(COVER_DIR)/top-runs.log 2>&1; rc=$$?; \
	 tail -n 1 $(COVER_DIR)/top-runs.log; \
	 echo "coverage top runs ($(COVER_TOP_BUILDS)): $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	 [ $$rc -eq 0 ] || { grep -E '^(FAILED|ERROR)' $(COVER_DIR)/top-runs.log; exit 1; }
