# =============================================================================
# formal.mk : formal proofs of the units at small sizes
# =============================================================================

BUILD_DIR      ?= build
FORMAL_DIR     := formal
FORMAL_OUT     := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS    ?= $(or $(JOBS),2)

# every task of every proof file, as FILE:TASK or FILE:-
FORMAL_SBY   := $(sort $(wildcard $(FORMAL_DIR)/*.sby))
FORMAL_TASKS := $(foreach f,$(FORMAL_SBY),$(addprefix $(basename $(notdir $(f))):,\
                  $(or $(shell awk '/^\[tasks\]/ { s = 1; next } /^\[/ { s = 0 } s && NF { print $$1 }' $(f)),-)))
FORMAL_RUNS  := $(addprefix $(FORMAL_OUT)/run/,$(subst :,@,$(FORMAL_TASKS)))

# The frontend drops the index of a size cast that holds an int'() cast, as
# in older lending loops of the flip banks. The proofs read a copy with that
# cast removed (the index is below NUM_CH either way), or the file as it is
# where the loop no longer has the cast.
FORMAL_PATCHED := asb_flip_syn_bank asb_flip_tog_bank
FORMAL_SRC     := $(addprefix $(FORMAL_OUT)/src/,$(addsuffix .sv,$(FORMAL_PATCHED)))

# The matcher and dematcher hold concurrent checks with disable iff and
# $isunknown outside their `ifndef SYNTHESIS region, which the frontend
# rejects. The proofs read copies of the Assabet-PAS units without the lines
# from the Assertions title to that region.
FORMAL_PAS     := asb_pas_match asb_pas_dematch asb_pas_tx_in asb_pas_tx_out asb_pas_rx_in asb_pas_rx_out
FORMAL_SRC     += $(addprefix $(FORMAL_OUT)/src/pas/,$(addsuffix .sv,$(FORMAL_PAS)))

.PHONY: formal formal-clean

formal: $(FORMAL_SRC)
	@rm -rf $(FORMAL_OUT)/run; mkdir -p $(FORMAL_OUT)/run
	@printf '%-28s %-8s %-28s %5s\n' proof result scope time
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) -f $(FORMAL_DIR)/formal.mk BUILD_DIR=$(BUILD_DIR) \
	   FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) formal-runs; rc=$$?; \
	 echo "formal: $$(( $$(date +%s) - start ))s in all"; \
	 if [ $$rc -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	 echo "formal: all proofs passed"

.PHONY: formal-runs
formal-runs: $(FORMAL_RUNS)

$(FORMAL_OUT)/run/%: $(FORMAL_SRC)
	@mkdir -p $(FORMAL_OUT)/run
	@file=$(word 1,$(subst @, ,$*)); task=$(word 2,$(subst @, ,$*)); \
	 bash $(FORMAL_DIR)/sby_run.sh $(FORMAL_DIR)/$$file.sby $$task $(abspath $(FORMAL_OUT)) $(FORMAL_TIMEOUT)

$(FORMAL_OUT)/src/%.sv: rtl/%.sv
	@mkdir -p $(dir $@)
	@sed "s/\[CHX_W'((int'(rr_r) + k) % NUM_CH)\]/[(int'(rr_r) + k) % NUM_CH]/" $< > $@
	@if grep -q "CHX_W'((int'" $@; then echo "formal: a cast is left in $@"; exit 1; fi

$(FORMAL_OUT)/src/pas/%.sv: rtl/pas/%.sv
	@mkdir -p $(dir $@)
	@awk '/^  \/\/ Assertions$$/ { cut = 1; next } /^`ifndef SYNTHESIS/ { cut = 0 } !cut' $< > $@
	@if awk '/^`ifndef SYNTHESIS/ { s = 1 } /^`endif/ { s = 0 } !s' $@ | grep -q 'assert property'; then \
	   echo "formal: a concurrent check is left outside the checker region of $@"; exit 1; fi

formal-clean:
	rm -rf $(FORMAL_OUT)
