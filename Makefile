# =============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of the combiner
# =============================================================================

export URN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD           ?= $(URN_ROOT)/build
BUILDS          := urn_tdmr3 urn_tdmr2

include $(URN_ROOT)/tools/tools.mk
include $(URN_ROOT)/dv/tests/tests.mk

.PHONY: all ci check-tools lint elab test regs-check mutants mutants-locate syn-unit syn-stages

all: lint elab test

# the test command of the README
ci: lint elab test mutants formal coverage

check-tools:
	@for t in $(TOOLS_NEEDED); do \
	  command -v $$t > /dev/null || { echo "missing tool: $$t"; exit 1; }; \
	done

# =============================================================================
# Lint
# =============================================================================

VERILATOR_LINT := verilator --lint-only -Wall --timing \
                  $(URN_ROOT)/rtl/lint_waivers.vlt -f $(URN_ROOT)/rtl/macros.f

lint: $(addprefix lint-,$(BUILDS)) format-check

lint-%:
	$(VERILATOR_LINT) -f $(URN_ROOT)/rtl/$*.f --top-module $*
	slang --quiet -Weverything -Wno-unused -f $(URN_ROOT)/rtl/macros.f \
	  -f $(URN_ROOT)/rtl/$*.f --top $*

# =============================================================================
# Layout of the RTL: make format rewrites every file in place, and
# make format-check, part of lint, fails on every file that differs from its
# formatted text or that the formatter can't read.
# =============================================================================

FORMAT       ?= verible-verilog-format
FORMAT_FLAGS := --flagfile=$(URN_ROOT)/.verible-format.flags --failsafe_success=false
TOOLS_NEEDED += $(FORMAT)

# the coefficient package keeps the layout of its generator
FORMAT_FILES  = $(filter-out %/urn_farrow_coef_pkg.sv,$(wildcard $(URN_ROOT)/rtl/*.sv \
                $(URN_ROOT)/rtl/*.svh $(URN_ROOT)/rtl/macros/*.sv))

.PHONY: format format-check format-tokens

format:
	$(FORMAT) $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

format-check:
	@command -v $(FORMAT) > /dev/null || { echo "missing tool: $(FORMAT)"; exit 1; }
	@mkdir -p $(BUILD)/format
	@fail=0; for f in $(FORMAT_FILES); do \
	  out=$(BUILD)/format/$$(basename $$f); \
	  if ! $(FORMAT) $(FORMAT_FLAGS) $$f > $$out 2> $$out.log; then \
	    cat $$out.log; echo "format error: $$f"; fail=1; \
	  elif ! cmp -s $$f $$out; then \
	    echo "not formatted: $$f"; fail=1; \
	  fi; \
	done; \
	test $$fail -eq 0 && echo "PASS format-check" || { echo "FAIL format-check, run make format"; exit 1; }

# every file against its formatted text, token by token
format-tokens:
	@command -v $(FORMAT) > /dev/null || { echo "missing tool: $(FORMAT)"; exit 1; }
	@mkdir -p $(BUILD)/format
	@for f in $(FORMAT_FILES); do \
	  $(FORMAT) $(FORMAT_FLAGS) $$f > $(BUILD)/format/$$(basename $$f) || exit 1; \
	done
	python3 $(URN_ROOT)/scripts/format_tokens.py \
	  $(foreach f,$(FORMAT_FILES),$(f) $(BUILD)/format/$(notdir $(f)))

# =============================================================================
# Elaboration with chip rules
# =============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$*,$(URN_ROOT)/rtl/$*.f,$(BUILD)/elab/$*.log)
	@grep -iE 'latch|loop|undriven|multiply' $(BUILD)/elab/$*.log || true

# =============================================================================
# Unit tests: dv/unit/NAME holds tb_NAME.sv, files.f and any C sources
# =============================================================================

UNIT_TESTS := $(notdir $(wildcard $(URN_ROOT)/dv/unit/*))

# module started from a random two-state value, where it is not urn_NAME
UNIT_DUT_track := urn_align_track

test-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	cd $(BUILD)/unit/$* && $(call sim_run,tb_$*,$(URN_ROOT)/dv/unit/$*/files.f,$(wildcard $(URN_ROOT)/dv/unit/$*/*.c),$(or $(UNIT_DUT_$*),urn_$*),$(BUILD)/unit/$*/sim.log)
	@grep -E '^(PASS|FAIL|RESULT)' $(BUILD)/unit/$*/sim.log || true

# The adaptation testbench draws its first zone from the seed, and a short
# target there pushes the branch centroid hardest, so it runs at several seeds.
ADAPT_SEEDS ?= 1 2 3 4 5 6 7 8

.PHONY: test-unit-adapt-seeds
test-unit-adapt-seeds:
	@fail=0; for s in $(ADAPT_SEEDS); do \
	  $(MAKE) --no-print-directory test-unit-adapt BUILD=$(BUILD)/adapt_seeds/$$s SIM_SEED=$$s \
	    > /dev/null 2>&1; \
	  line=$$(grep -E '^(PASS|FAIL)' $(BUILD)/adapt_seeds/$$s/unit/adapt/sim.log 2> /dev/null); \
	  echo "seed $$s: $${line:-NOT RUN}"; \
	  case "$$line" in PASS*) ;; *) fail=1 ;; esac; \
	done; \
	test $$fail -eq 0

test: regs-check test-gen test-gen-interp test-gen-budget-listed $(addprefix test-unit-,$(UNIT_TESTS)) \
      test-unit-adapt-seeds test-top

# the accuracy budget; a verdict of FAIL is reported without failing the target
# only while the known-issues list names it, and no verdict at all fails
test-gen-budget-listed:
	@mkdir -p $(BUILD)/gen
	@$(MAKE) --no-print-directory test-gen-budget > $(BUILD)/gen/budget.log 2>&1 || true
	@grep -E '^(FAIL|ok  |PASS) ' $(BUILD)/gen/budget.log | grep -vE '^ok  ' || true
	@if grep -q '^PASS urn_budget' $(BUILD)/gen/budget.log; then \
	  echo "PASS        test-gen-budget"; \
	elif grep -q '^FAIL urn_budget' $(BUILD)/gen/budget.log && grep -q '^budget ' $(KNOWN_ISSUES); then \
	  echo "KNOWN ISSUE test-gen-budget"; \
	else \
	  tail -20 $(BUILD)/gen/budget.log; echo "FAIL        test-gen-budget"; exit 1; \
	fi

# the committed register header equals a fresh generation
regs-check:
	python3 $(URN_ROOT)/scripts/gen_regs.py --check

# =============================================================================
# Synthesis of one unit: make syn-unit UNIT=urn_interp
# =============================================================================

syn-unit:
	$(SYN_UNIT) $(UNIT) $(BUILD)/syn/$(UNIT) -I$(URN_ROOT)/rtl \
	  $(URN_ROOT)/rtl/urn_tdmr_pkg.sv $(URN_ROOT)/rtl/urn_farrow_coef_pkg.sv $(filter-out %_pkg.sv %urn_tdmr_core.sv %urn_tdmr3.sv %urn_tdmr2.sv,$(wildcard $(URN_ROOT)/rtl/urn_*.sv))

# Worst slack into each pipeline stage of one unit, the port delays kept at
# 40% of 1,739 ps: make syn-stages UNIT=urn_timing PERIOD=1539
PERIOD ?= 1739

syn-stages:
	$(SYN_STAGES) $(UNIT) $(BUILD)/syn-stages/$(UNIT)-$(PERIOD) $(PERIOD)

# One unit of the sources, or of commit EQ_CAND, proved equal to the same
# unit at another commit:
# make eq-rtl UNIT=urn_adapt EQ_REF=main
# make eq-rtl UNIT=urn_align_track EQ_REF=HEAD~1 EQ_CAND=HEAD EQ_FLATTEN=u_lags EQ_METHOD=cut
EQ_REF  ?= HEAD
EQ_CAND ?=

.PHONY: eq-rtl

eq-rtl:
	rm -rf $(BUILD)/eq-rtl/$(UNIT)-ref $(BUILD)/eq-rtl/$(UNIT)-cand
	mkdir -p $(BUILD)/eq-rtl/$(UNIT)-ref
	git -C $(URN_ROOT) archive $(EQ_REF) rtl | tar x -C $(BUILD)/eq-rtl/$(UNIT)-ref
	$(if $(EQ_CAND),mkdir -p $(BUILD)/eq-rtl/$(UNIT)-cand && \
	  git -C $(URN_ROOT) archive $(EQ_CAND) rtl | tar x -C $(BUILD)/eq-rtl/$(UNIT)-cand)
	$(EQ_RTL) $(UNIT) $(BUILD)/eq-rtl/$(UNIT)-ref \
	  $(if $(EQ_CAND),$(BUILD)/eq-rtl/$(UNIT)-cand,$(URN_ROOT)) $(BUILD)/eq-rtl/$(UNIT)

# =============================================================================
# Mutants: each row of the table applied to a copy and run against its test
# =============================================================================

mutants:
	$(URN_ROOT)/scripts/mutants_run.sh $(URN_ROOT)/dv/mutants/table.tsv $(BUILD)/mutants

# every row's old text looked up in the present sources, nothing run
mutants-locate:
	$(URN_ROOT)/scripts/mutants_run.sh $(URN_ROOT)/dv/mutants/table.tsv $(BUILD)/mutants locate

# =============================================================================
# Formal proofs with SymbiYosys, and the same properties bound in simulation
# =============================================================================

.PHONY: formal formal-proofs formal-sim coverage

formal: formal-proofs formal-sim

formal-proofs:
	$(URN_ROOT)/dv/formal/run_formal.sh $(BUILD)/formal

formal-sim:
	@mkdir -p $(BUILD)/formal_sim/obuf $(BUILD)/formal_sim/regs $(BUILD)/formal_sim/top
	cd $(BUILD)/formal_sim/obuf && $(call sim_run,tb_obuf,$(URN_ROOT)/dv/unit/obuf/files.f $(URN_ROOT)/dv/formal/sim_obuf.f,,urn_obuf,$(BUILD)/formal_sim/obuf/sim.log)
	cd $(BUILD)/formal_sim/regs && $(call sim_run,tb_regs,$(URN_ROOT)/dv/unit/regs/files.f $(URN_ROOT)/dv/formal/sim_regs.f,$(URN_ROOT)/dv/unit/regs/tb_regs.c,urn_regs,$(BUILD)/formal_sim/regs/sim.log)
	cd $(BUILD)/formal_sim/top && $(call sim_run,tb_top,$(URN_ROOT)/dv/tb/urn_tdmr3_tb.f $(URN_ROOT)/dv/formal/sim_inreg.f $(URN_ROOT)/dv/formal/sim_regs.f,$(TOP_C_SOURCES),urn_tdmr3,$(BUILD)/formal_sim/top/sim.log)
	@grep -hE '^(PASS|FAIL)' $(BUILD)/formal_sim/*/sim.log

formal-sim: SIM_PLUSARGS = +URN_TEST=smoke +URN_SEED=$(SIM_SEED)

# =============================================================================
# Line, branch and cover-point coverage of the unit and top-level tests with
# Verilator
# =============================================================================

# Top-level tests of the coverage run: every test but the ones below, which
# are left out for their run time with the reasons of section 14.11
COV_TOP_SKIP  ?= long accuracy capture mixed dstep anchor refine lockedge
COV_TOP_TESTS ?= $(filter-out $(COV_TOP_SKIP),$(TOP_TESTS))

# builds and runs at once, one per core
COV_JOBS      ?= $(shell nproc)

coverage:
	COV_TOP_TESTS="$(COV_TOP_TESTS)" COV_KNOWN="$(KNOWN_ISSUES)" COV_JOBS="$(COV_JOBS)" \
	  $(URN_ROOT)/dv/coverage/run_coverage.sh $(BUILD)/coverage

# =============================================================================
# Layout of each unit, routed netlists against the RTL, gate-level runs
# =============================================================================

# Units by layout time, the longest first, so that a parallel run ends soonest.
# Each job also gives the router PNR_CORES threads.
PNR_UNITS := urn_adapt urn_comb urn_pdet urn_align urn_interp urn_skew urn_align_track \
             urn_regs urn_mon urn_obuf urn_timing urn_zone urn_seq urn_fe urn_inreg
PNR_JOBS  ?= 2
EQ_JOBS   ?= 2

# modules of the core that are not laid out alone
PNR_SKIP  := urn_rst_sync

.PHONY: pnr pnr-check pnr-units pnr-report eq eq-units gls \
        $(addprefix pnr-,$(PNR_UNITS)) $(addprefix eq-,$(PNR_UNITS))

# Every unit is run even after one fails, and the table is printed either way.
pnr:
	@fail=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) -Otarget pnr-check pnr-units || fail=1; \
	python3 $(URN_ROOT)/scripts/pnr_report.py $(BUILD)/pnr $(PNR_UNITS) || fail=1; \
	exit $$fail

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# A unit that the core gains must be added to PNR_UNITS, or it is never laid out.
pnr-check:
	@found=$$(sed -nE 's/^\s*(urn_[a-z0-9_]+)\s+(#|u_).*/\1/p' $(URN_ROOT)/rtl/urn_tdmr_core.sv | sort -u); \
	test -n "$$found" || { echo "no unit instances found in urn_tdmr_core.sv"; exit 1; }; \
	missing=$$(echo "$$found" | grep -vxF $(addprefix -e ,$(PNR_UNITS) $(PNR_SKIP))); \
	test -z "$$missing" || { echo "units of the core missing from PNR_UNITS:" $$missing; exit 1; }; \
	echo "$$(echo "$$found" | wc -l) modules of the core, each laid out or in PNR_SKIP"

pnr-report:
	python3 $(URN_ROOT)/scripts/pnr_report.py $(BUILD)/pnr $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(PNR_UNIT) $* $(BUILD)/pnr

eq:
	@fail=0; \
	$(MAKE) --no-print-directory -k -j$(EQ_JOBS) -Otarget eq-units || fail=1; \
	python3 $(URN_ROOT)/scripts/pnr_report.py --eq $(BUILD)/pnr $(PNR_UNITS) || fail=1; \
	exit $$fail

eq-units: $(addprefix eq-,$(PNR_UNITS))

$(addprefix eq-,$(PNR_UNITS)): eq-%:
	$(EQ_UNIT) $* $(BUILD)/pnr

# Within make signoff, each unit's check follows its own layout.
ifeq ($(EQ_AFTER_PNR),1)
$(addprefix eq-,$(PNR_UNITS)): eq-%: pnr-%
endif

# =============================================================================
# Netlists of the whole builds, made again when a source of the build's file
# list, the constraints or the synthesis script is newer
# =============================================================================

SYN_NETLISTS := $(foreach b,$(BUILDS),$(BUILD)/synth/$(b)/$(b).syn.v)

.PHONY: synth

# both builds whole, with cells, timing and failing paths by unit
synth: $(SYN_NETLISTS)

# allowed miss of each build's whole-design estimate, in ps
SYN_LIMIT_urn_tdmr3 := 150
SYN_LIMIT_urn_tdmr2 := 92

.PHONY: synth-check
synth-check: $(SYN_NETLISTS)
	@fail=0; \
	$(foreach b,$(BUILDS),$(SYN_CHECK) $(BUILD)/synth $(b) $(SYN_LIMIT_$(b)) || fail=1;) \
	exit $$fail

build_sources = $(subst $${URN_ROOT},$(URN_ROOT),$(filter $${URN_ROOT}/%.sv,$(file < $(URN_ROOT)/rtl/$(1).f)))

.SECONDEXPANSION:
$(SYN_NETLISTS): $(BUILD)/synth/%.syn.v: $$(call build_sources,$$(notdir $$*)) $(URN_ROOT)/rtl/$$(notdir $$*).f \
                 $(URN_ROOT)/syn/urn_tdmr.sdc $(SYN_TOP_DEPS)
	rm -f $@
	$(SYN_TOP) $(BUILD)/synth $(notdir $*) || { rm -f $@; exit 1; }

# the synthesized netlist of each build from X, in the smoke test
gls: gls-urn_tdmr3 gls-urn_tdmr2

GLS_DEFINES_urn_tdmr2 := +define+URN_TDMR2

gls-%: SIM_PLUSARGS = +URN_TEST=smoke +URN_SEED=$(SIM_SEED)
gls-%: $(BUILD)/synth/$$*/$$*.syn.v
	@mkdir -p $(BUILD)/gls/$*
	cd $(BUILD)/gls/$* && $(call gls_run,tb_top,$(GLS_DEFINES_$*) $<,$(URN_ROOT)/dv/gls/urn_gls_tb.f,$(TOP_C_SOURCES),$(BUILD)/gls/$*/sim.log)
	@grep -E '^(PASS|FAIL)' $(BUILD)/gls/$*/sim.log
	@test $$(grep -cE '^PASS' $(BUILD)/gls/$*/sim.log) -eq 2

# =============================================================================
# Layout, equivalence, both netlists and the gate-level runs in one parallel
# run of SIGNOFF_JOBS jobs, with the builds' synthesis started first because
# the gate-level runs wait for it
# =============================================================================

SIGNOFF_JOBS ?= 2

.PHONY: signoff

signoff:
	@fail=0; \
	$(MAKE) --no-print-directory -k -j$(SIGNOFF_JOBS) -Otarget EQ_AFTER_PNR=1 pnr-check synth eq-units gls || fail=1; \
	python3 $(URN_ROOT)/scripts/pnr_report.py --eq $(BUILD)/pnr $(PNR_UNITS) || fail=1; \
	for b in $(BUILDS); do \
	  if test "$$(cat $(BUILD)/gls/$$b/sim.log 2> /dev/null | grep -cE '^PASS')" -eq 2 \
	     && test $(BUILD)/gls/$$b/sim.log -nt $(BUILD)/synth/$$b/$$b.syn.v; then \
	    echo "gls $$b: pass"; \
	  else \
	    echo "gls $$b: FAIL"; fail=1; \
	  fi; \
	done; \
	exit $$fail
