# Bonham-DLL build and check targets. Tool commands live in tools/flow.mk.

TEST   ?=
SEED   ?= 1
BER    ?=
PARAMS ?= default
SIM    ?= sim
LIST   ?=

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

.PHONY: all lint test elab irs-enc harq-crc harq-kept harq-patch rxchk-harq adapt coverage formal \
        mutants model synth pnr gl gl-netlist gl-sim txbuf-harq clean $(addprefix lint-,$(ALL_SETS)) \
        lint-harq_tx lint-replay lint-harq_crc lint-harq_kept lint-harq_patch harq-rx lint-harq_rx \
        harq-rx-req lint-harq_rx_req burst-harq reorder-harq

all: lint test elab

# Lint every shipped build, first the synthesized text, then with the bound
# checkers; the builds run side by side
lint: $(addprefix lint-,$(CHECK_SETS)) lint-harq_tx lint-replay lint-harq_crc lint-harq_kept lint-harq_patch \
      lint-harq_rx lint-harq_rx_req

$(addprefix lint-,$(ALL_SETS)): lint-%:
	@mkdir -p $(BUILD)/lint
	@{ $(call verilator_lint,$(PARAMS_$*)); } > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }
	@{ $(call slang_lint,$(PARAMS_$*)); } > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }
	@echo "lint: $* clean"

# The HARQ sender is also linted as its own top, at the buffer size and
# depth of each build
HARQ_TX_RTL   := rtl/bnh_pkg.sv rtl/bnh_ram_sp.sv rtl/bnh_ram_1r1w.sv rtl/bnh_fifo.sv rtl/bnh_fifo_chk.sv \
                 rtl/bnh_golay_enc.sv rtl/bnh_hdr_crc.sv rtl/bnh_hdr_enc.sv rtl/bnh_crc32.sv -f rtl/harq_tx.f
HARQ_TX_FILES := $(HARQ_TX_RTL) -f $(MODELS_F)
harq_tx_params = $(filter BUF_BYTES=% IRS_DEPTH=%,$(PARAMS_$(1)))

lint-harq_tx:
	@mkdir -p $(BUILD)/lint
	@$(foreach p,$(CHECK_SETS),\
	  { $(call verilator_lint_unit,$(HARQ_TX_FILES),bnh_harq_tx,$(call harq_tx_params,$(p))); } \
	    > $(BUILD)/lint/verilator_harq_tx_$(p).log 2>&1 || { cat $(BUILD)/lint/verilator_harq_tx_$(p).log; exit 1; }; \
	  { $(call slang_lint_unit,$(HARQ_TX_FILES),bnh_harq_tx,$(call harq_tx_params,$(p))); } \
	    > $(BUILD)/lint/slang_harq_tx_$(p).log 2>&1 || { cat $(BUILD)/lint/slang_harq_tx_$(p).log; exit 1; }; \
	  echo "lint: harq_tx at $(p) clean";)

# The HARQ replay decoder on its own
REPLAY_F := rtl/harq_replay.f
lint-replay:
	@mkdir -p $(BUILD)/lint
	@{ $(call verilator_lint_unit,-f $(REPLAY_F),bnh_harq_replay); } > $(BUILD)/lint/verilator_replay.log 2>&1 || { cat $(BUILD)/lint/verilator_replay.log; exit 1; }
	@{ $(call slang_lint_unit,-f $(REPLAY_F),bnh_harq_replay); } > $(BUILD)/lint/slang_replay.log 2>&1 || { cat $(BUILD)/lint/slang_replay.log; exit 1; }
	@echo "lint: replay clean"

# HARQ parts linted on their own, each at the builds given as NAME=VALUE joined by +:
# name, file list, top module, builds
define unit_lint
lint-$(1):
	@mkdir -p $$(BUILD)/lint
	@set -e; for p in $(4); do \
	  g=$$$$(echo $$$$p | sed 's/^/-G/; s/+/ -G/g'); n=_$$$$(echo $$$$p | sed 's/BUF_BYTES=//; s/+IRS_DEPTH=/_/'); \
	  { $$(call verilator_lint_unit,$(2) $$$$g,$(3)); } > $$(BUILD)/lint/verilator_$(1)$$$$n.log 2>&1 || { cat $$(BUILD)/lint/verilator_$(1)$$$$n.log; exit 1; }; \
	  { $$(call slang_lint_unit,$(2) $$$$g,$(3)); } > $$(BUILD)/lint/slang_$(1)$$$$n.log 2>&1 || { cat $$(BUILD)/lint/slang_$(1)$$$$n.log; exit 1; }; \
	done
	@echo "lint: $(1) clean"
endef
UNIT_LINT_SIZES := BUF_BYTES=2097152+IRS_DEPTH=16 BUF_BYTES=65536+IRS_DEPTH=8
HARQ_RX_RTL := rtl/harq_rx.f
HARQ_RX_SETS := $(UNIT_LINT_SIZES)
$(eval $(call unit_lint,harq_crc,-f rtl/harq_crc.f,bnh_harq_crc,BUF_BYTES=2097152 BUF_BYTES=65536))
$(eval $(call unit_lint,harq_kept,-f rtl/harq_kept.f -f $(MODELS_F),bnh_harq_kept,$(UNIT_LINT_SIZES)))
$(eval $(call unit_lint,harq_patch,-f rtl/harq_patch.f,bnh_harq_patch,$(UNIT_LINT_SIZES)))
$(eval $(call unit_lint,harq_rx,-f $(HARQ_RX_RTL) -f $(MODELS_F),bnh_harq_rx,$(UNIT_LINT_SIZES)))
$(eval $(call unit_lint,harq_rx_req,-f rtl/harq_rx_req.f -f $(MODELS_F),bnh_harq_rx_req,$(UNIT_LINT_SIZES)))

# Regression of CI's list, or of the full list with LIST=full, or one test with TEST=name; PARAMS=name
# alone runs the rows of that set
test:
	@LIST="$(LIST)" dv/scripts/regress.sh "$(TEST)" "$(SEED)" "$(BER)" "$(if $(filter command line,$(origin PARAMS)),$(PARAMS))"

# Unit testbenches of the HARQ parts, each at two builds given as BUF_BYTES:IRS_DEPTH, in the
# simulator or SIM=verilator: target, run script, builds
define unit_bench
$(1):
	@set -e; for p in $(3); do b=$$$${p%:*}; d=$$$${p#*:}; \
	  if [ "$$(SIM)" = verilator ]; then SIM=verilator BUF_BYTES=$$$$b IRS_DEPTH=$$$$d SEED=$$(SEED) $(2); \
	  else SIM=tools SIM_CMD=tools/simulate BUF_BYTES=$$$$b IRS_DEPTH=$$$$d SEED=$$(SEED) $(2); fi; \
	done
endef
UNIT_BENCH_SIZES := 65536:8 2097152:16
$(eval $(call unit_bench,irs-enc,dv/irs/run_enc.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,harq-crc,dv/harq/run_crc.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,harq-kept,dv/harq/run_kept.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,harq-patch,dv/harq/run_patch.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,harq-rx,dv/harq/run_rx.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,harq-rx-req,dv/harq/run_rx_req.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,rxchk-harq,dv/harq/run_rxchk.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,txbuf-harq,dv/harq/run_txbuf.sh,$(UNIT_BENCH_SIZES)))

$(eval $(call unit_bench,burst-harq,dv/harq/run_burst.sh,$(UNIT_BENCH_SIZES)))
$(eval $(call unit_bench,reorder-harq,dv/harq/run_reorder.sh,$(UNIT_BENCH_SIZES)))

# Adaptation table: goodput of each fixed mode and of adaptation at four BERs, side by side
adapt:
	@dv/scripts/adapt.sh

# Elaboration rules: no latch, loop, undriven or multiply driven net, on the top, the HARQ sender,
# the replay decoder, the HARQ receiver and its request section
elab:
	@mkdir -p $(BUILD); set -e; $(foreach p,$(CHECK_SETS),echo "elab: $(p)"; $(call elab_rules,$(p));)
	@set -e; $(foreach p,$(CHECK_SETS),echo "elab: harq_tx at $(p)"; \
	  $(call elab_rules_unit,bnh_harq_tx,$(HARQ_TX_RTL),$(call harq_tx_params,$(p)),$(BUILD)/elab_harq_tx_$(p).log);)
	@echo "elab: replay"; $(call elab_rules_unit,bnh_harq_replay,-f $(REPLAY_F),,$(BUILD)/elab_replay.log)
	@set -e; $(foreach p,$(HARQ_RX_SETS),echo "elab: harq_rx at $(p)"; \
	  $(call elab_rules_unit,bnh_harq_rx,-f $(HARQ_RX_RTL),$(subst +, ,$(p)),$(BUILD)/elab_harq_rx.log);)
	@echo "elab: harq_rx_req at 2 MiB, depth 16"; \
	  $(call elab_rules_unit,bnh_harq_rx_req,-f rtl/harq_rx_req.f,BUF_BYTES=2097152 IRS_DEPTH=16,$(BUILD)/elab_harq_rx_req_max.log)
	@echo "elab: harq_rx_req at 64 KiB, depth 8"; \
	  $(call elab_rules_unit,bnh_harq_rx_req,-f rtl/harq_rx_req.f,BUF_BYTES=65536 IRS_DEPTH=8,$(BUILD)/elab_harq_rx_req_min.log)

# Protocol models, outside CI: the message model with and without link-downs,
# then the transmit-store pipeline model, then the HARQ model at three sizes
# (items:link-downs:held entries:banks), each without the covers its sizes cannot reach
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
	@set -e; for run in 3:0:2:2 2:1:2:2 3:0:1:1; do \
	  set -- $$(echo $$run | tr : ' '); name=harq_$$1$$2$$3$$4; \
	  drop="/-- HELD = $$((3 - $$3))$$/d"; \
	  if [ $$2 = 0 ]; then drop="$$drop; /-- LINK_DOWNS = 1$$/d"; fi; \
	  sed -e "s/^  NITEMS: [0-9]*;/  NITEMS: $$1;/; s/^  LINK_DOWNS: [0-9]*;/  LINK_DOWNS: $$2;/" \
	    -e "s/^  HELD: [0-9]*;/  HELD: $$3;/; s/^  NBANK: [0-9]*;/  NBANK: $$4;/; $$drop" \
	    model/bnh_harq.m > $(BUILD)/model/$$name.m; \
	  rumur --threads 2 --output $(BUILD)/model/$$name.c $(BUILD)/model/$$name.m; \
	  cc $(MODEL_CFLAGS) -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  echo "model: HARQ, NITEMS=$$1 LINK_DOWNS=$$2 HELD=$$3 NBANK=$$4"; \
	  timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 || true; \
	  grep -q "No error found" $(BUILD)/model/$$name.log || { grep -v explored $(BUILD)/model/$$name.log | tail -60; exit 1; }; \
	  grep "states," $(BUILD)/model/$$name.log; \
	done

# Line and branch coverage of the RTL in Verilator over the rows of dv/coverage/tests.list (top-level
# tests at two builds and the IRS testbench at both depths), per unit, with the test plan's cover
# points merged with those of the last whole regression and of the proofs (make test and make
# formal first); fails on a failed build or run, a missing report, a cover point not hit, or a
# figure below COV_MIN percent
COV_JOBS ?= 2
COV_MIN  ?= 90
coverage:
	@COV_JOBS=$(COV_JOBS) COV_MIN=$(COV_MIN) dv/coverage/run.sh

# Planted faults, every row of the table, each run on a copy of rtl/ by its own
# runs (dv/mutants/tests.tsv), two at a time unless JOBS says otherwise
mutants:
	@dv/mutants/run.sh --ci

# Synthesis of the full-size top against syn/bnh_top.sdc
synth:
	@$(call synth)

# Proofs: every task of every formal/*/*.sby, each file within FORMAL_TIMEOUT seconds;
# a failed, undecided or timed-out task fails. The test plan's cover points that a cover task
# reaches are then reported in build/formal in the form of a simulation run's, for the merge.
FORMAL_SBY     := $(sort $(wildcard formal/*/*.sby))
FORMAL_TIMEOUT ?= 1800

formal:
	@mkdir -p $(BUILD)/formal && rm -f $(BUILD)/formal/cover_runs.txt $(BUILD)/formal/*.cover && touch $(BUILD)/formal/started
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
	python3 dv/coverage/points.py formal $(BUILD)/formal || rc=1; \
	if [ $$rc -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; echo "formal: all proofs passed"

clean:
	rm -rf $(BUILD)

# LAYOUT
# Each unit is laid out on its own at the sign-off build from syn/pnr/config.mk
# and syn/pnr/constraints.sdc. The decoder is laid out whole (dec), and its
# lane modules and packer on their own too, with the parameters that the
# sign-off build gives them. A row is: top, then parameters.
PNR_DIR  := $(BUILD)/pnr
PNR_JOBS ?= 2
PNR_rst_sync         := bnh_rst_sync
PNR_csr              := bnh_csr BUF_BYTES=65536 IRS_DEPTH=8 NUM_CLASSES=4
PNR_ingress          := bnh_ingress BUF_BYTES=65536 NUM_CLASSES=4
PNR_txbuf            := bnh_txbuf BUF_BYTES=65536 NUM_CLASSES=4
PNR_burst            := bnh_burst BUF_BYTES=65536 NUM_CLASSES=4
PNR_irs_enc          := bnh_irs_enc IRS_DEPTH=8
PNR_hdr_rx           := bnh_hdr_rx
PNR_dec_syndrome     := bnh_rs_syndrome P=8
PNR_dec_bm           := bnh_rs_bm
PNR_dec_root_count   := bnh_rs_root_count C=16
PNR_dec_chien_forney := bnh_rs_chien_forney P=8
PNR_dec_pack         := bnh_irs_dec_pack IRS_DEPTH=8
PNR_dec              := bnh_irs_dec IRS_DEPTH=8
PNR_rxchk            := bnh_rxchk BUF_BYTES=65536 NUM_CLASSES=4
PNR_reorder          := bnh_reorder BUF_BYTES=65536 NUM_CLASSES=4
PNR_ack              := bnh_ack BUF_BYTES=65536 NUM_CLASSES=4
PNR_la               := bnh_la
PNR_harq_tx          := bnh_harq_tx BUF_BYTES=65536 IRS_DEPTH=8
PNR_harq_replay      := bnh_harq_replay
PNR_harq_rx          := bnh_harq_rx BUF_BYTES=65536 IRS_DEPTH=8
PNR_CLOCKS_csr       := clk pclk
# The platform's grid needs a die some 20 um wide, more than two flops fill
PNR_ENV_rst_sync     := CORE_UTILIZATION= DIE_AREA="0 0 24 24" CORE_AREA="2 2 22 22"
# The reorder store's receive data go from its input ports through one gate to
# the write register, and after detailed routing the tree reaches that group of
# flops about 12 ps later than repair estimated (-1.3 ps at WC and -3.3 at BC
# with 10 ps), so its hold is repaired to 25 ps
PNR_ENV_reorder      := HOLD_SLACK_MARGIN=25
# The whole decoder is about twice the largest unit, so its equivalence check
# gets a longer budget
pnr-dec: PNR_EQ_BUDGET = 3600
PNR_UNITS := rst_sync la csr ingress txbuf burst irs_enc hdr_rx dec_syndrome dec_bm dec_root_count \
             dec_chien_forney dec_pack dec rxchk reorder ack harq_tx harq_replay harq_rx

# Layouts run PNR_JOBS at a time; the table lists every unit, and a unit
# without a row fails
pnr:
	@mkdir -p $(PNR_DIR) && rm -f $(PNR_DIR)/summary.tsv
	@rc=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || rc=1; \
	{ printf 'unit\tparameters\tcells+macros\tWC setup WNS\tTNS\tWC hold WNS\tTNS\tBC setup WNS\tTNS\tBC hold WNS\tTNS\tDRC\tunrouted\thold buffers\tequivalence\tseconds\tresult\n'; \
	  cat $(PNR_DIR)/summary.tsv; } | column -t -s "$$(printf '\t')"; \
	for u in $(PNR_UNITS); do grep -q "^$$u	" $(PNR_DIR)/summary.tsv || { echo "pnr: no result for $$u"; rc=1; }; done; \
	exit $$rc

pnr-%:
	@set -u; dir=$(PNR_DIR)/$*; top=$(word 1,$(PNR_$*)); mkdir -p $$dir; \
	test -n "$$top" || { echo "pnr: unit $* is not listed"; exit 1; }; \
	start=$$(date +%s); \
	{ $(call pnr_synth,$(word 1,$(PNR_$*)),$(wordlist 2,9,$(PNR_$*)),$$dir) && \
	  { $(if $(PNR_ENV_$*),export $(PNR_ENV_$*);) $(call pnr_flow,$(word 1,$(PNR_$*)),$$dir); }; } || \
	  echo "pnr $*: layout did not finish"; \
	secs=$$(( $$(date +%s) - start )); \
	for corner in WC BC; do \
	  libs=$$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	    DESIGN_NAME=$$top print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p"); \
	  CORNER_LIBS="$$libs" RESULTS=$(CURDIR)/$$dir/flow/results/asap7/$$top/base DESIGN_NAME=$$top \
	    sta -no_splash -exit syn/pnr/corner_sta.tcl > $$dir/flow/sta_$$corner.log 2>&1 || true; \
	done; \
	if [ -f $$dir/flow/results/asap7/$$top/base/6_final.v ]; then \
	  $(call pnr_equivalence,$(word 1,$(PNR_$*)),$(wordlist 2,9,$(PNR_$*)),$$dir,$(or $(PNR_CLOCKS_$*),clk)); \
	fi; \
	python3 syn/pnr/check_layout.py --name $* --flow $$dir/flow --design $$top --seconds $$secs \
	  --params "$(wordlist 2,9,$(PNR_$*))" --equivalence $$dir/eq --summary $(PNR_DIR)/summary.tsv

# GATE LEVEL
# The synthesized netlist of the sign-off build under the RTL's name: the reset
# test from an unknown start in the simulator, then the smoke test of the
# top-level testbench in Verilator, with the netlist as instance A and the RTL,
# renamed bnh_top_rtl, as instance B. The simulator's smoke run outgrew the
# machine's memory. Verilator takes the netlist as plain assigns written from
# the cells' Liberty functions, which are first compared with the kit's cell
# models. gl-netlist writes the netlist and gl-sim runs the tests on it.
PARAMS_signoff := BUF_BYTES=65536 IRS_DEPTH=8 NUM_CLASSES=4
GL_DIR  := $(BUILD)/gl
GL_SEED ?= 1
# Extra plusargs of the smoke test, such as +TRACE to follow its bursts
GL_PLUSARGS ?=
# Jobs of the smoke test's C++ compile
GL_VERILATOR_JOBS ?= 3
GL_MACROS := fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
GL_LIBERTY = $(foreach k,AO INVBUF OA SIMPLE SEQ,$(firstword $(wildcard $(ASAP7_NLDM)/asap7sc7p5t_$(k)_RVT_TT_nldm_*.lib*)))

gl:
	@$(MAKE) --no-print-directory gl-netlist
	@$(MAKE) --no-print-directory gl-sim

gl-netlist:
	@$(call gl_netlist,$(PARAMS_signoff),$(GL_DIR))

gl-sim:
	@test -f $(GL_DIR)/bnh_top_gates.v || { echo "gl: no netlist, run make gl"; exit 1; }
	@sed 's/^module bnh_top\b/module bnh_top_rtl/' rtl/bnh_top.sv > $(GL_DIR)/bnh_top_rtl.sv
	@sed '/^rtl\/bnh_top\.sv$$/d' rtl/bnh.f > $(GL_DIR)/rtl_units.f
	@python3 dv/gl/reset_flops.py $(GL_DIR)/bnh_top_gates.v u_dut.g_gates.u_gates $(GL_DIR)/gl_flops.svh
	@rc=0; $(call gl_reset_test,$(GL_DIR),$(GL_DIR)/gl_reset.log) || rc=1; \
	grep -E '^(PASS|FAIL) gl_reset|ERROR' $(GL_DIR)/gl_reset.log | head -40; \
	grep -q '^PASS gl_reset' $(GL_DIR)/gl_reset.log || rc=1; \
	python3 dv/gl/check_cells.py $(foreach l,$(GL_LIBERTY),--liberty $(l)) $(foreach m,$(GL_MACROS),--keep $(m)) \
	  --models $(GL_DIR)/cells.f --dir $(GL_DIR)/cells $(GL_DIR)/bnh_top_gates.v > $(GL_DIR)/cells.log 2>&1; \
	cells=$$?; cat $(GL_DIR)/cells.log; \
	if [ $$cells -eq 0 ]; then \
	  GL_VERILATOR_JOBS=$(GL_VERILATOR_JOBS) GL_LIBERTY="$(GL_LIBERTY)" GL_MACROS="$(GL_MACROS)" \
	    dv/gl/smoke_verilator.sh $(GL_SEED) "$(PARAMS_signoff)" "$(GL_PLUSARGS)" || rc=1; \
	else echo "gl: cell check failed, smoke test not run"; rc=1; fi; \
	[ $$rc -eq 0 ] || echo "gl: FAILED"; exit $$rc
