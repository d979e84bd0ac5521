# Commands of the team's tools. Only this folder names them.

VERILATOR ?= verilator
SLANG     ?= slang
POPPY     ?= poppy
GATESYN   ?= gatesyn

# $(1): parameter assignments NAME=value
gparams = $(foreach a,$(1),-G$(a))

define verilator_lint
$(VERILATOR) --lint-only -Wall -DSYNTHESIS -f $(RTL_F) -f $(MODELS_F) --top-module bnh_top $(call gparams,$(1)) && \
$(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET -f $(RTL_F) -f $(MODELS_F) --top-module bnh_top $(call gparams,$(1))
endef

define slang_lint
$(SLANG) -q -f $(RTL_F) -f $(MODELS_F) --top bnh_top $(call gparams,$(1))
endef

define elab_rules
$(GATESYN) lint --top bnh_top --rules chip --no-latches --ours rtl/models/fakeram7_256x256.sv \
  --ours rtl/models/fakeram7_2048x39.sv --ours rtl/models/fakeregfile_128x64.sv \
  $(foreach a,$(PARAMS_$(1)),-G $(a)) -f $(RTL_F) > $(BUILD)/elab_$(1).log 2>&1 || { cat $(BUILD)/elab_$(1).log; exit 1; }; \
  cat $(BUILD)/elab_$(1).log
endef

# SYNTHESIS
ASAP7_NLDM ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/lib/NLDM
SYNTH_THREADS ?= $(shell nproc)
SYNTH_F ?= $(RTL_F)
SYNTH_DIR ?= $(BUILD)/synth

# Standard cells first: the first library sets the time unit (ps), the macros' own is ns
SYNTH_LIBS := \
  $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_NLDM)/fakeram7_256x256.lib \
  $(ASAP7_NLDM)/fakeram7_2048x39.lib \
  $(ASAP7_NLDM)/fakeregfile_128x64.lib

# $(1): top, $(2): constraint files, $(3): output folder, $(4): parameter assignments, $(5): file list
define synth_run
mkdir -p $(3) && \
start=$$(date +%s) && \
{ $(GATESYN) tools/synth.tcl -top $(1) $(foreach c,$(2),-sdc $(c)) -out $(3) -threads $(SYNTH_THREADS) \
  $(foreach a,$(4),-param $(a)) $(foreach l,$(SYNTH_LIBS),-lib $(l)) -f $(5) > $(3)/synth.log 2>&1 || \
  { tail -n 40 $(3)/synth.log; exit 1; }; } && \
grep -E '^(ERROR|Warning|Note: \[FLOW-04[0-9]\])' $(3)/synth.log; \
echo "synthesis of $(1): $$(( $$(date +%s) - start )) s, netlist $(3)/$(1).v" && \
grep -q 'FLOW-040.* is met with' $(3)/synth.log || { echo "synthesis of $(1): clock not met"; exit 1; }
endef

# Full-size top with the chip constraints
define synth
$(call synth_run,bnh_top,syn/bnh_top.sdc,$(SYNTH_DIR),$(PARAMS_default),$(SYNTH_F))
endef
