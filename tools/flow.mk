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

# A unit that is not in bnh_top yet, as its own top.
# $(1): files and -f lists, $(2): top, $(3): parameter assignments
define verilator_lint_unit
$(VERILATOR) --lint-only -Wall -DSYNTHESIS $(1) --top-module $(2) $(call gparams,$(3)) && \
$(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET $(1) --top-module $(2) $(call gparams,$(3))
endef

define slang_lint_unit
$(SLANG) -q $(1) --top $(2) $(call gparams,$(3))
endef

define elab_rules
$(GATESYN) lint --top bnh_top --rules chip --no-latches --ours rtl/models/fakeram7_256x256.sv \
  --ours rtl/models/fakeram7_2048x39.sv --ours rtl/models/fakeregfile_128x64.sv \
  $(foreach a,$(PARAMS_$(1)),-G $(a)) -f $(RTL_F) > $(BUILD)/elab_$(1).log 2>&1 || { cat $(BUILD)/elab_$(1).log; exit 1; }; \
  cat $(BUILD)/elab_$(1).log
endef

# The same rules for a unit that is not in bnh_top yet.
# $(1): top, $(2): files and -f lists, $(3): parameter assignments, $(4): log
define elab_rules_unit
$(GATESYN) lint --top $(1) --rules chip --no-latches --ours rtl/models/fakeram7_256x256.sv \
  --ours rtl/models/fakeram7_2048x39.sv --ours rtl/models/fakeregfile_128x64.sv \
  $(foreach a,$(3),-G $(a)) $(2) > $(4) 2>&1 || { cat $(4); exit 1; }; \
  cat $(4)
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

# LAYOUT
# Synthesis with its inner stages, the stock flow on laypnr, and eqcheck of
# the routed netlist against the RTL. The layout's config and constraints are
# syn/pnr/config.mk and syn/pnr/constraints.sdc.
LAYPNR     ?= $(shell command -v laypnr)
EQCHECK    ?= eqcheck
FLOW_HOME  ?= /opt/orfs/flow
PNR_CORES  ?= 3
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
# Wall-clock budget of one equivalence check, in seconds
PNR_EQ_BUDGET ?= 1200

empty :=
space := $(empty) $(empty)
comma := ,
# $(1): words, written as a list of quoted items
yaml_list = [$(subst $(space),$(comma)$(space),$(strip $(foreach w,$(1),'$(w)')))]

# $(1): top, $(2): parameter assignments, $(3): folder of this layout
define pnr_synth
mkdir -p $(3)/syn && rm -rf $(3)/syn/stages && \
$(GATESYN) tools/synth.tcl -top $(1) -sdc syn/pnr/constraints.sdc -out $(3)/syn -stages $(3)/syn/stages \
  -threads $(PNR_CORES) $(foreach a,$(2),-param $(a)) $(foreach l,$(SYNTH_LIBS),-lib $(l)) -f $(RTL_F) \
  > $(3)/syn/synth.log 2>&1 && \
sed -n 's/^Note: \[FLOW-040\] //p' $(3)/syn/synth.log > $(3)/syn/estimate_note.txt || \
{ tail -n 20 $(3)/syn/synth.log; false; }
endef

# The flow runs in a make of its own: it goes wrong under -k or a shared -j.
# $(1): top, $(2): folder of this layout
define pnr_flow
rm -rf $(2)/flow && \
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(2)/syn/$(1).v WORK_HOME=$(CURDIR)/$(2)/flow \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) > $(2)/flow.log 2>&1 || { tail -n 30 $(2)/flow.log; false; }
endef

# Reference of the RTL and the job for the routed netlist. The checker refuses
# inputs in its own folder, so they lie one folder below. Only exit 0 passes.
# It searches on as many threads as the layout had.
# $(1): top, $(2): parameter assignments, $(3): folder of this layout, $(4): clocks
define pnr_equivalence
rm -rf $(3)/eq && mkdir -p $(3)/eq/in && \
cp $(3)/flow/results/asap7/$(1)/base/6_final.v $(3)/eq/in/net.v && cp -r $(3)/syn/stages $(3)/eq/in/stages && \
$(GATESYN) ref --top $(1) $(foreach a,$(2),-G $(a)) $(foreach l,$(SYNTH_LIBS),--lib $(l)) --ignore-assertions \
  -o $(3)/eq/in/ref.v --findings $(3)/eq/in/findings.txt -f $(RTL_F) > $(3)/eq/ref.log 2>&1 && \
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: $(call yaml_list,$(SYNTH_LIBS))"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: $(call yaml_list,$(4))"; \
  $(if $(word 2,$(4)),echo "control_rule: off";) \
  echo "hints: ['in/stages']"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'eqcheck.log'"; \
  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
  echo "threads: $(PNR_CORES)"; } > $(3)/eq/job.yaml && \
rc=0; ( cd $(3)/eq && $(EQCHECK) --config job.yaml > run.log 2>&1 ) || rc=$$?; \
echo $$rc > $(3)/eq/exit_code; \
grep -h 'Verdict' $(3)/eq/run.log | sed 's/.*Verdict: //' | head -n 1 > $(3)/eq/verdict.txt; \
echo "eqcheck $(1): exit $$rc, $$(cat $(3)/eq/verdict.txt)"
endef

# GATE LEVEL
# Netlist of the whole top for simulation, and the kit's cell models.
# $(1): parameter assignments, $(2): folder
ASAP7_MODELS ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/verilog/stdcell
define gl_netlist
mkdir -p $(2)/synth && \
$(GATESYN) tools/synth.tcl -top bnh_top -sdc syn/bnh_top.sdc -out $(2)/synth -threads $(SYNTH_THREADS) \
  $(foreach a,$(1),-param $(a)) $(foreach l,$(SYNTH_LIBS),-lib $(l)) -f $(SYNTH_F) > $(2)/synth/synth.log 2>&1 || \
  { tail -n 20 $(2)/synth/synth.log; false; } && \
grep -h '^Note: \[FLOW-040\]' $(2)/synth/synth.log && \
sed 's/^module bnh_top\b/module bnh_top_gates/' $(2)/synth/bnh_top.v > $(2)/bnh_top_gates.v && \
ls $(ASAP7_MODELS)/asap7sc7p5t_*_RVT_TT_*.v $(ASAP7_MODELS)/empty.v > $(2)/cells.f
endef

# $(1): folder with gl_flops.svh, $(2): log
define gl_reset_test
tools/simulate --gates -f dv/gl/bnh_gl.f +incdir+$(1) dv/gl/tb_gl_reset.sv --top tb_gl_reset --seed 1 > $(2) 2>&1
endef
