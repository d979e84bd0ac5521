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
