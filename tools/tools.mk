# =============================================================================
# tools.mk
# Tool commands behind the project's make targets
# =============================================================================

# simulator
SIM          ?= poppy
SIM_SEED     ?= 1
SIM_FLAGS    ?= --timescale 1ns/1ps

# sim_run TOP, FILELISTS, C_SOURCES, DUT_MODULE, LOG
define sim_run
	$(SIM) sim $(SIM_FLAGS) $(addprefix -f ,$(2)) $(3) --top $(1) --seed $(SIM_SEED) \
	  --two-state=random:$(SIM_SEED) --two-state-module $(4) $(SIM_PLUSARGS) > $(5) 2>&1 \
	  || { tail -40 $(5); exit 1; }
endef

# chip-rule elaboration lint, macro models trusted and kept as black boxes
MACRO_MODELS ?= $(wildcard $(URN_ROOT)/rtl/macros/*.sv)
ELAB         ?= gatesyn
define elab_run
	$(ELAB) lint --top $(1) --rules chip --no-latches \
	  $(foreach m,$(MACRO_MODELS),--ours $(m) --blackbox $(basename $(notdir $(m)))) \
	  -f $(2) > $(3) 2>&1 || { cat $(3); exit 1; }
endef

# one unit synthesized and timed at the slow corner
SYN_UNIT     ?= $(URN_ROOT)/tools/syn_unit.sh

# one unit at a given period, with the worst slack into each pipeline stage
SYN_STAGES   ?= $(URN_ROOT)/tools/syn_stages.sh

# whole builds synthesized and timed at the slow corner
SYN_TOP      ?= $(URN_ROOT)/tools/syn_top.sh
SYN_TOP_DEPS := $(URN_ROOT)/tools/syn_top.sh $(URN_ROOT)/tools/syn_top.tcl

# a whole build's estimate against its allowed miss: SYN_CHECK OUTDIR TOP PS
SYN_CHECK    ?= $(URN_ROOT)/tools/syn_check.sh

# every tool the targets call, checked before a run
TOOLS_NEEDED := poppy gatesyn verilator verilator_coverage slang sby yosys gcc python3 shuf openssl

# one unit synthesized, placed and routed, and its routed netlist proved
PNR_UNIT     ?= $(URN_ROOT)/tools/pnr_unit.sh
EQ_UNIT      ?= $(URN_ROOT)/tools/eq_unit.sh
TOOLS_NEEDED += laypnr eqcheck

# one unit of the sources proved equal to the same unit of another tree, by
# the checker's search or (EQ_METHOD=cut) register by register with Yosys
EQ_METHOD    ?= search
EQ_RTL_search := $(URN_ROOT)/tools/eq_rtl.sh
EQ_RTL_cut    := $(URN_ROOT)/tools/eq_rtl_cut.sh
EQ_RTL       ?= $(EQ_RTL_$(EQ_METHOD))

FLOW_HOME    ?= /opt/orfs/flow

# gate-level run from X: gls_run TOP, NETLIST_AND_DEFINES, FILELISTS, C_SOURCES, LOG
ASAP7_CELL_MODELS ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
                     $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
define gls_run
	$(SIM) sim $(SIM_FLAGS) -nospecify $(2) $(ASAP7_CELL_MODELS) $(addprefix -f ,$(3)) $(4) \
	  --top $(1) --seed $(SIM_SEED) $(SIM_PLUSARGS) > $(5) 2>&1 || { tail -40 $(5); exit 1; }
endef
