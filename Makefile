# Bonham-DLL build and check targets. Tool commands live in tools/flow.mk.

TEST   ?=
SEED   ?= 1
BER    ?=
PARAMS ?= default
SIM    ?= sim

BUILD  := build

# Builds across the specified ranges: buffers of 64 KiB to 2 MiB, depth 8 or 16, 1 to 4 classes.
# The largest legal build (max) is also the default, so it is linted and tested as default.
PARAMS_min           := BUF_BYTES=65536 IRS_DEPTH=8 NUM_CLASSES=1
PARAMS_default       := BUF_BYTES=2097152 IRS_DEPTH=16 NUM_CLASSES=4
PARAMS_max           := BUF_BYTES=2097152 IRS_DEPTH=16 NUM_CLASSES=4
PARAMS_small_deep    := BUF_BYTES=65536 IRS_DEPTH=16 NUM_CLASSES=4
PARAMS_large_shallow := BUF_BYTES=2097152 IRS_DEPTH=8 NUM_CLASSES=2
PARAMS_mid_three     := BUF_BYTES=262144 IRS_DEPTH=8 NUM_CLASSES=3
PARAM_SETS           := min default small_deep large_shallow mid_three

# PARAMS=name on the command line narrows lint and elab to that set
ifeq ($(origin PARAMS),command line)
CHECK_SETS := $(PARAMS)
else
CHECK_SETS := $(PARAM_SETS)
endif

RTL_F    := rtl/bnh.f
MODELS_F := rtl/models.f
TB_F     := dv/tb.f

include tools/flow.mk

ALL_SETS := $(patsubst PARAMS_%,%,$(filter PARAMS_%,$(.VARIABLES)))

.PHONY: all lint test elab adapt coverage formal mutants model synth pnr clean $(addprefix lint-,$(ALL_SETS))

all: lint test elab

# Lint every shipped build, first the synthesized text, then with the bound
# checkers; the builds run side by side
lint: $(addprefix lint-,$(CHECK_SETS))

$(addprefix lint-,$(ALL_SETS)): lint-%:
	@mkdir -p $(BUILD)/lint
	@{ $(call verilator_lint,$(PARAMS_$*)); } > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }
	@{ $(call slang_lint,$(PARAMS_$*)); } > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }
	@echo "lint: $* clean"

# Regression, or one test with TEST=name; PARAMS=name alone runs the rows of that set
test:
	@dv/scripts/regress.sh "$(TEST)" "$(SEED)" "$(BER)" "$(if $(filter command line,$(origin PARAMS)),$(PARAMS))"

# Adaptation table: goodput of each fixed mode and of adaptation at four BERs, side by side
adapt:
	@dv/scripts/adapt.sh

# Elaboration rules: no latch, loop, undriven or multiply driven net
elab:
	@set -e; for p in $(CHECK_SETS); do echo "elab: $$p"; $(call elab_rules,$$p); done

# Protocol models, outside CI: the message model with and without link-downs,
# then the transmit-store pipeline model
MODEL_CFLAGS := -O2 -mcx16
model:
	@mkdir -p $(BUILD)/model
	@set -e; for v in 1 0; do \
	  sed "s/^  LINK_DOWNS: 1;/  LINK_DOWNS: $$v;/" model/bnh_arq.m > $(BUILD)/model/arq_$$v.m; \
	  rumur --output $(BUILD)/model/arq_$$v.c $(BUILD)/model/arq_$$v.m; \
	  cc $(MODEL_CFLAGS) -o $(BUILD)/model/arq_$$v $(BUILD)/model/arq_$$v.c -lpthread; \
	  echo "model: ARQ messages, LINK_DOWNS=$$v"; \
	  timeout 300 $(BUILD)/model/arq_$$v > $(BUILD)/model/arq_$$v.log 2>&1 || true; \
	  grep -q "No error found" $(BUILD)/model/arq_$$v.log || { grep -v explored $(BUILD)/model/arq_$$v.log | tail -60; exit 1; }; \
	  grep "states," $(BUILD)/model/arq_$$v.log; \
	done
	@rumur --output $(BUILD)/model/txbuf_pipe.c model/bnh_txbuf_pipe.m
	@cc $(MODEL_CFLAGS) -o $(BUILD)/model/txbuf_pipe $(BUILD)/model/txbuf_pipe.c -lpthread
	@echo "model: transmit-store pipeline"
	@timeout 300 $(BUILD)/model/txbuf_pipe > $(BUILD)/model/txbuf_pipe.log 2>&1 || true
	@grep -q "No error found" $(BUILD)/model/txbuf_pipe.log || { grep -v explored $(BUILD)/model/txbuf_pipe.log | tail -60; exit 1; }
	@grep "states," $(BUILD)/model/txbuf_pipe.log

# Planted faults of the units listed in dv/mutants/enabled, each run on a copy of rtl/
mutants:
	@dv/mutants/run.sh --ci

# Synthesis of the full-size top against syn/bnh_top.sdc
synth:
	@$(call synth)

# Proofs: every task of every formal/*/*.sby, each file within FORMAL_TIMEOUT seconds;
# a failed, undecided or timed-out task fails
FORMAL_SBY     := $(sort $(wildcard formal/*/*.sby))
FORMAL_TIMEOUT ?= 1800

formal:
	@mkdir -p $(BUILD)/formal
	@rc=0; for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  log=$(CURDIR)/$(BUILD)/formal/$$n.log; \
	  r=0; ( cd $$(dirname $$f) && timeout $(FORMAL_TIMEOUT) sby -f $$n.sby --prefix $(CURDIR)/$(BUILD)/formal/$$n ) > $$log 2>&1 || r=$$?; \
	  if [ $$r -eq 124 ]; then echo "formal: $$n TIMEOUT after $(FORMAL_TIMEOUT)s, see $$log"; rc=1; \
	  elif [ $$r -ne 0 ]; then echo "formal: $$n FAILED (exit $$r), see $$log"; rc=1; fi; \
	  sed -n 's|.*\[.*/formal/\([^]]*\)\] DONE (\([A-Z]*\).*|\1 \2|p' $$log | while read task result; do \
	    secs=$$(sed -n "s|.*\[.*/formal/$$task\] summary: Elapsed clock time.*(\([0-9]*\)).*|\1|p" $$log); \
	    echo "formal: $$task $$result $${secs}s"; \
	  done; \
	done; \
	if [ $$rc -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; echo "formal: all proofs passed"

clean:
	rm -rf $(BUILD)
