# =============================================================================
# tests.mk
# Top-level tests of both builds, included by the Makefile
# =============================================================================

TOP_TESTS     := clean smoke rates long b2b gate sync stall cfg align ta reset latency accuracy zonestep tastrong \
                 dead taone wrap mask trackres capture zoneinv readback drift mixed dstep anchor \
                 ofslimit standin adaptsat deadeach capstop zoneread apbdrop caprearm anchorfade lonereturn \
                 rankout deadfig handback deadbest noload refine lockedge

# qualification, offset clamp and correlator
TOP_TESTS     += deadqual deadlevel validlow ofsclamp corrpair entrysir entrydrop

# gain restore
TOP_TESTS     += freezeloss freezemask twoloss restorelevel

# lock, erased-lane level and weak reader
TOP_TESTS     += tatwo weakrdr slipflag weakstep

# erased lanes where an erasure ends
TOP_TESTS     += taend tasweep taspan tashare

# own-track figures after erasures that end at the data start
TOP_TESTS     += tablock

TOP_BUILDS    := urn_tdmr3 urn_tdmr2
TOP_C_SOURCES  = $(wildcard $(URN_ROOT)/dv/model/*.c) $(URN_ROOT)/dv/gen/urn_gen.c \
                 $(URN_ROOT)/dv/gen/urn_solve.c $(URN_ROOT)/dv/tb/urn_prog.c

.PHONY: test-top test-gen test-gen-interp test-gen-cordic test-gen-budget gen-tune test-gen-anchor test-gen-accuracy gen-fade gen-weak gen-side \
        test-top-accuracy-seeds vl-top $(addprefix test-top-,$(TOP_TESTS))

# =============================================================================
# Self-check of the readback generator and the solver
# =============================================================================

GEN_CC ?= cc

# model_prog NAME[, MODEL_DIR]: dv/gen/NAME.c linked with the model runner, the
# generator, the solver, the zone programming and the reference model, whose
# headers come from MODEL_DIR too
define model_prog
	@mkdir -p $(BUILD)/gen
	$(GEN_CC) -std=c11 -O2 -Wall -Wextra -I$(or $(2),$(URN_ROOT)/dv/model) -o $(BUILD)/gen/$(1) \
	  $(URN_ROOT)/dv/gen/$(1).c $(URN_ROOT)/dv/gen/urn_run.c $(URN_ROOT)/dv/gen/urn_gen.c \
	  $(URN_ROOT)/dv/gen/urn_solve.c $(URN_ROOT)/dv/tb/urn_prog.c \
	  $(wildcard $(or $(2),$(URN_ROOT)/dv/model)/*.c) -lm
endef

test-gen:
	@mkdir -p $(BUILD)/gen
	$(GEN_CC) -std=c11 -O2 -Wall -Wextra -o $(BUILD)/gen/urn_gen_check \
	  $(URN_ROOT)/dv/gen/urn_gen_check.c $(URN_ROOT)/dv/gen/urn_gen.c $(URN_ROOT)/dv/gen/urn_solve.c -lm
	$(BUILD)/gen/urn_gen_check

# the model's Farrow filter against an ideal interpolator at 97% + 1%
test-gen-interp:
	@mkdir -p $(BUILD)/gen
	$(GEN_CC) -std=c11 -O2 -Wall -Wextra -o $(BUILD)/gen/urn_interp_err \
	  $(URN_ROOT)/dv/gen/urn_interp_err.c $(URN_ROOT)/dv/gen/urn_gen.c $(URN_ROOT)/dv/gen/urn_solve.c -lm
	$(BUILD)/gen/urn_interp_err

# phase error of the model's normalized reader CORDIC against atan2
test-gen-cordic:
	@mkdir -p $(BUILD)/gen
	$(GEN_CC) -std=c11 -O2 -Wall -Wextra -Wno-unused-function -I$(URN_ROOT)/dv/model \
	  -o $(BUILD)/gen/urn_cordic_err $(URN_ROOT)/dv/gen/urn_cordic_err.c \
	  $(filter-out %/urn_m_align.c,$(wildcard $(URN_ROOT)/dv/model/*.c)) -lm
	$(BUILD)/gen/urn_cordic_err

# shares of the accuracy budget on the model alone, three rates by five skews
test-gen-budget:
	$(call model_prog,urn_budget)
	$(BUILD)/gen/urn_budget

# zone settings on the model alone: $(BUILD)/gen/urn_tune key=value ...
gen-tune:
	$(call model_prog,urn_tune)

# the fifteen accuracy settings on the model alone, seeds 1 to 3 of both reader
# counts, outside the test target
test-gen-accuracy:
	$(call model_prog,urn_accuracy)
	$(BUILD)/gen/urn_accuracy

# Long run of one zone on the model alone, outside the test target: 5,000
# sectors of both reader counts
ANCHOR_SECTORS ?= 5000

test-gen-anchor:
	$(call model_prog,urn_anchor)
	$(BUILD)/gen/urn_anchor readers=3 sectors=$(ANCHOR_SECTORS); three=$$?; \
	  $(BUILD)/gen/urn_anchor readers=2 sectors=$(ANCHOR_SECTORS); two=$$?; \
	  test $$three -eq 0 && test $$two -eq 0

# The anchorfade test's fading reader on the model alone, outside the test
# target: its branch against the solver's at the same SIR, both builds
FADE_ARGS ?=

gen-fade:
	$(call model_prog,urn_fade)
	$(BUILD)/gen/urn_fade readers=3 $(FADE_ARGS); three=$$?; \
	  $(BUILD)/gen/urn_fade readers=2 $(FADE_ARGS); two=$$?; \
	  test $$three -eq 0 && test $$two -eq 0

# The weakrdr test's zone on the model alone, outside the test target: the
# coefficient update of the datasheet against the solver, its eigenmodes and
# the reference model at the same steps, both builds. WEAK_ARGS=update=1
# scales the replica's gradient by branch power and update=2 decorrelates it,
# and neither reaches the reference model.
WEAK_ARGS ?=

gen-weak:
	$(call model_prog,urn_weak)
	$(BUILD)/gen/urn_weak readers=3 $(WEAK_ARGS)
	$(BUILD)/gen/urn_weak readers=3 model=1 $(WEAK_ARGS)
	$(BUILD)/gen/urn_weak readers=2 $(WEAK_ARGS)
	$(BUILD)/gen/urn_weak readers=2 model=1 $(WEAK_ARGS)

# The align test's reader with the adjacent-track preamble on the generator
# alone, outside the test target: the turn of its phasor and the best shifted
# copy of its own preamble, both builds
gen-side:
	@mkdir -p $(BUILD)/gen
	$(GEN_CC) -std=c11 -O2 -Wall -Wextra -o $(BUILD)/gen/urn_side \
	  $(URN_ROOT)/dv/gen/urn_side.c $(URN_ROOT)/dv/gen/urn_gen.c $(URN_ROOT)/dv/gen/urn_solve.c -lm
	$(BUILD)/gen/urn_side

# =============================================================================
# One test on one build: test-top-NAME-BUILD
# =============================================================================

# TOP_PLUSARGS adds plusargs of a diagnosis run, for example +URN_JUDGE_MODEL
TOP_PLUSARGS ?=

define top_test_rule
.PHONY: test-top-$(1)-$(2)
test-top-$(1)-$(2): SIM_PLUSARGS = +URN_TEST=$(1) +URN_SEED=$$(SIM_SEED) $$(TOP_PLUSARGS)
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

# every run, listed known issues reported without failing the target
TOP_JOBS     ?= $(shell nproc)
KNOWN_ISSUES ?= $(URN_ROOT)/dv/tests/known_issues.txt

test-top:
	$(URN_ROOT)/dv/tests/run_top.sh $(firstword $(MAKEFILE_LIST)) $(BUILD) $(TOP_JOBS) \
	  $(KNOWN_ISSUES) "$(TOP_TESTS)" "$(TOP_BUILDS)"

# accuracy at three seeds on both builds, outside the test target; seed 1 is
# the run of make test-top
ACC_SEEDS ?= 1 2 3
ACC_JOBS  ?= 2

test-top-accuracy-seeds:
	$(URN_ROOT)/dv/tests/accuracy_seeds.sh $(firstword $(MAKEFILE_LIST)) $(BUILD) $(ACC_JOBS) \
	  "$(ACC_SEEDS)" "$(TOP_BUILDS)"

# =============================================================================
# Testbench in Verilator, for coverage: the C side is built as C into a
# library first, because Verilator compiles .c sources as C++
# =============================================================================

VL_CC    ?= cc
VL_CLIB  := $(BUILD)/vl/liburn_c.a
VL_FLAGS ?= --binary --timing --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -O1

$(VL_CLIB): $(TOP_C_SOURCES)
	@mkdir -p $(BUILD)/vl/c
	cd $(BUILD)/vl/c && for f in $(TOP_C_SOURCES); do \
	  $(VL_CC) -std=c11 -O2 -fPIC -c $$f -o $$(basename $$f .c).o || exit 1; \
	done
	ar rcs $@ $(BUILD)/vl/c/*.o

vl-top-%: $(VL_CLIB)
	verilator $(VL_FLAGS) $(VL_EXTRA) --top-module tb_top -f $(URN_ROOT)/dv/tb/$*_tb.f \
	  -Mdir $(BUILD)/vl/$* $(VL_CLIB) -LDFLAGS -lm -o tb_$*

vl-top: $(addprefix vl-top-,$(TOP_BUILDS))

# =============================================================================
# Lock margin of acquisition on the model alone, outside make test (77
# minutes on two processes): $(BUILD)/gen/urn_lock.log
# =============================================================================

LOCK_JOBS ?= 2

.PHONY: test-gen-lock

test-gen-lock:
	$(call model_prog,urn_lock)
	nice $(BUILD)/gen/urn_lock jobs=$(LOCK_JOBS) $(LOCK_ARGS) | tee $(BUILD)/gen/urn_lock.log
	@grep -q '^PASS' $(BUILD)/gen/urn_lock.log

# =============================================================================
# Slip event against the written bits on the model alone, outside make test
# (about 20 minutes on two processes with the defaults)
# =============================================================================

SLIP_JOBS ?= 2
SLIP_ARGS ?= sectors=600

.PHONY: gen-slip
gen-slip:
	$(call model_prog,urn_slip)
	nice $(BUILD)/gen/urn_slip jobs=$(SLIP_JOBS) $(SLIP_ARGS) | tee $(BUILD)/gen/urn_slip.log
	@grep -q '^PASS' $(BUILD)/gen/urn_slip.log

# =============================================================================
# Preamble acquisition against interference, model only
# =============================================================================

# Four cases at 40%, 70% and 97% + 1% on both reader counts, and the lone
# reader with the others in TA at 97% + 1%. SIR_MODEL may name a copy of the
# model folder for a trial of an estimator change.
SIR_MODEL   ?=
SIR_SECTORS ?= 10000
SIR_LONE    ?= 1000
SIR_JOBS    ?= 2

.PHONY: gen-sir
gen-sir:
	$(call model_prog,urn_sir,$(SIR_MODEL))
	rm -f $(BUILD)/gen/urn_sir.log
	fail=0; for n in 3 2; do \
	  nice $(BUILD)/gen/urn_sir readers=$$n sectors=$(SIR_SECTORS) jobs=$(SIR_JOBS) \
	    >> $(BUILD)/gen/urn_sir.log || fail=1; \
	  nice $(BUILD)/gen/urn_sir readers=$$n sectors=0 lone=$(SIR_LONE) jobs=$(SIR_JOBS) \
	    >> $(BUILD)/gen/urn_sir.log || fail=1; \
	done; grep -v '^  ' $(BUILD)/gen/urn_sir.log; test $$fail -eq 0

# coherence test of the short phasors: clean readers at the ends of both bands
# and at 70%, then the cases of gen-sir with one reader at 0 dB
COHERENCE_SECTORS ?= 300
COHERENCE_RATES   ?= 40:-1 40:1 70:0 79:-1 78.9:1 97:-1 97:1

.PHONY: gen-coherence
gen-coherence:
	$(call model_prog,urn_coherence)
	for n in 3 2; do \
	  for point in $(COHERENCE_RATES); do \
	    echo "rate $${point%:*}% offset $${point#*:}%, $$n readers"; \
	    $(BUILD)/gen/urn_coherence channel=0 readers=$$n sectors=$(COHERENCE_SECTORS) \
	      rate=$${point%:*} offset=$${point#*:} | grep -E '^SIR (reader [0-9] coherent|sync)' || exit 1; \
	  done; \
	  for ch in 1 2; do \
	    echo "channel $$ch, $$n readers"; \
	    $(BUILD)/gen/urn_coherence channel=$$ch readers=$$n sectors=$(COHERENCE_SECTORS) \
	      | grep -E '^SIR (reader [0-9] coherent|sync)' || exit 1; \
	  done; \
	done

# =============================================================================
# Equalizer and target drift over one zone on the model alone, outside make
# test (about four minutes). WALK_MODEL may name a copy of the model folder.
# =============================================================================

WALK_MODEL ?=
WALK_ARGS  ?= readers=3 sectors=5000

.PHONY: gen-walk
gen-walk:
	$(call model_prog,urn_walk,$(WALK_MODEL))
	nice $(BUILD)/gen/urn_walk $(WALK_ARGS) | tee $(BUILD)/gen/urn_walk.log
