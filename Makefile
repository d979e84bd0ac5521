# Bonham-DLL build and check targets. Tool commands live in tools/flow.mk.

TEST   ?=
SEED   ?= 1
BER    ?= 0
PARAMS ?= default
SIM    ?= sim

BUILD  := build

PARAMS_min     := BUF_BYTES=65536 IRS_DEPTH=8 NUM_CLASSES=1
PARAMS_default := BUF_BYTES=2097152 IRS_DEPTH=16 NUM_CLASSES=4
PARAMS_max     := BUF_BYTES=2097152 IRS_DEPTH=16 NUM_CLASSES=4
PARAM_SETS     := min default max

RTL_F    := rtl/bnh.f
MODELS_F := rtl/models.f
TB_F     := dv/tb.f

include tools/flow.mk

.PHONY: all lint test elab coverage formal mutants model synth pnr clean

all: lint test elab

# Lint every shipped build, first the synthesized text, then with the bound checkers
lint:
	@set -e; for p in $(PARAM_SETS); do \
	  echo "lint: $$p"; \
	  $(call verilator_lint,$(PARAMS_$$p)); \
	  $(call slang_lint,$(PARAMS_$$p)); \
	done

# Regression, or one test with TEST=name
test:
	@dv/scripts/regress.sh "$(TEST)" "$(SEED)" "$(BER)" "$(PARAMS)"

# Elaboration rules: no latch, loop, undriven or multiply driven net
elab:
	@set -e; for p in $(PARAM_SETS); do echo "elab: $$p"; $(call elab_rules,$$p); done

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

clean:
	rm -rf $(BUILD)
