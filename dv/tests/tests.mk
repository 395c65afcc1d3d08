# =============================================================================
# tests.mk
# Top-level tests of both builds, included by the Makefile
# =============================================================================

TOP_TESTS     := clean smoke rates long b2b gate sync stall cfg align ta reset latency accuracy
TOP_BUILDS    := urn_tdmr3 urn_tdmr2
TOP_C_SOURCES  = $(wildcard $(URN_ROOT)/dv/model/*.c) $(URN_ROOT)/dv/gen/urn_gen.c \
                 $(URN_ROOT)/dv/gen/urn_solve.c $(URN_ROOT)/dv/tb/urn_prog.c

.PHONY: test-top test-gen $(addprefix test-top-,$(TOP_TESTS))

# =============================================================================
# Self-check of the readback generator and the solver
# =============================================================================

GEN_CC ?= cc

test-gen:
	@mkdir -p $(BUILD)/gen
	$(GEN_CC) -std=c11 -O2 -Wall -Wextra -o $(BUILD)/gen/urn_gen_check \
	  $(URN_ROOT)/dv/gen/urn_gen_check.c $(URN_ROOT)/dv/gen/urn_gen.c $(URN_ROOT)/dv/gen/urn_solve.c -lm
	$(BUILD)/gen/urn_gen_check

# =============================================================================
# One test on one build: test-top-NAME-BUILD
# =============================================================================

define top_test_rule
.PHONY: test-top-$(1)-$(2)
test-top-$(1)-$(2): SIM_PLUSARGS = +URN_TEST=$(1) +URN_SEED=$$(SIM_SEED)
test-top-$(1)-$(2):
	@mkdir -p $$(BUILD)/top/$(2)/$(1)
	cd $$(BUILD)/top/$(2)/$(1) && $$(call sim_run,tb_top,$$(URN_ROOT)/dv/tb/$(2)_tb.f,$$(TOP_C_SOURCES),$(2),$$(BUILD)/top/$(2)/$(1)/sim.log)
	@grep -E '^(PASS|FAIL)' $$(BUILD)/top/$(2)/$(1)/sim.log
	@grep -qE '^PASS' $$(BUILD)/top/$(2)/$(1)/sim.log
endef

$(foreach t,$(TOP_TESTS),$(foreach b,$(TOP_BUILDS),$(eval $(call top_test_rule,$(t),$(b)))))

# =============================================================================
# One test on both builds, and every test
# =============================================================================

define top_pair_rule
test-top-$(1): test-top-$(1)-urn_tdmr3 test-top-$(1)-urn_tdmr2
endef

$(foreach t,$(TOP_TESTS),$(eval $(call top_pair_rule,$(t))))

test-top:
	@pass=0; fail=0; \
	for t in $(TOP_TESTS); do \
	  for b in $(TOP_BUILDS); do \
	    if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-top-$$t-$$b > /dev/null 2>&1; then \
	      pass=$$((pass + 1)); echo "PASS $$t $$b"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL $$t $$b"; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
