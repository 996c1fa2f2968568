SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

BUILD ?= build
LINT_FLIST ?= rtl/payload.f
TOP ?= gr_ctc_payload
FLIST ?= rtl/payload.f

export TMPDIR := /tmp

.PHONY: lint lint-gateway lint-demod lint-ldpc elab elab-gateway elab-demod elab-ldpc accuracy-demod \
  loss-budget-demod accuracy-ldpc test synth synth-timing area pnr pnr-units pnr-report pnr-slack gate accuracy coverage formal mutants format timing-acs

# The payload build is linted and elaborated at each of these window counts.
LINT_WINDOWS ?= 1 8
LINT_TOP = gr_lint_payload
LINT_SOURCES = -f $(LINT_FLIST) rtl/lint/$(LINT_TOP).sv

# The gateway build is linted and elaborated at its own window count.
GATEWAY_WINDOWS ?= 16
GATEWAY_LINT_TOP = gr_lint_gateway
GATEWAY_LINT_SOURCES = -f rtl/gateway.f rtl/lint/$(GATEWAY_LINT_TOP).sv

lint: $(addprefix lint-w,$(LINT_WINDOWS)) lint-gateway lint-demod lint-ldpc

lint-w%:
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(LINT_SOURCES) --top-module $(LINT_TOP) -GWindows=$*
	slang -q -Werror -Wunassigned-variable -Wundriven-port $(LINT_SOURCES) --top $(LINT_TOP) -G Windows=$*

lint-gateway:
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(GATEWAY_LINT_SOURCES) --top-module $(GATEWAY_LINT_TOP) \
	  -GWindows=$(GATEWAY_WINDOWS)
	slang -q -Werror -Wunassigned-variable -Wundriven-port $(GATEWAY_LINT_SOURCES) --top $(GATEWAY_LINT_TOP) \
	  -G Windows=$(GATEWAY_WINDOWS)

elab: $(addprefix elab-w,$(LINT_WINDOWS)) elab-gateway elab-demod elab-ldpc

elab-w%:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=$(LINT_TOP) ELAB_FLIST=$(LINT_FLIST) ELAB_FILES="rtl/lint/$(LINT_TOP).sv" ELAB_PARAMS="-G Windows=$*" \
	  yosys -q -l $(BUILD)/elab/w$*.log -c syn/elab.tcl

elab-gateway:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=$(GATEWAY_LINT_TOP) ELAB_FLIST=rtl/gateway.f ELAB_FILES="rtl/lint/$(GATEWAY_LINT_TOP).sv" \
	  ELAB_PARAMS="-G Windows=$(GATEWAY_WINDOWS)" yosys -q -l $(BUILD)/elab/gateway.log -c syn/elab.tcl

# The demodulator is linted and elaborated at its full size and at the small build of its tests
# (carriers-counter width).
DEMOD_BUILDS ?= 16-32 2-16
DEMOD_LINT_TOP = gr_lint_demod
DEMOD_LINT_SOURCES = -f rtl/demod/demod.f rtl/demod/lint/$(DEMOD_LINT_TOP).sv
demod_carriers = $(word 1,$(subst -, ,$(1)))
demod_counter = $(word 2,$(subst -, ,$(1)))

lint-demod: $(addprefix lint-demod-,$(DEMOD_BUILDS))

lint-demod-%:
	verilator --lint-only -Wall rtl/lint/waivers.vlt rtl/demod/lint/waivers.vlt $(DEMOD_LINT_SOURCES) \
	  --top-module $(DEMOD_LINT_TOP) -GCarriers=$(call demod_carriers,$*) -GCounterWidth=$(call demod_counter,$*)
	slang -q -Werror -Wunassigned-variable -Wundriven-port $(DEMOD_LINT_SOURCES) --top $(DEMOD_LINT_TOP) \
	  -G Carriers=$(call demod_carriers,$*) -G CounterWidth=$(call demod_counter,$*)

elab-demod: $(addprefix elab-demod-,$(DEMOD_BUILDS))

elab-demod-%:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=$(DEMOD_LINT_TOP) ELAB_FLIST=rtl/demod/demod.f ELAB_FILES="rtl/demod/lint/$(DEMOD_LINT_TOP).sv" \
	  ELAB_PARAMS="-G Carriers=$(call demod_carriers,$*) -G CounterWidth=$(call demod_counter,$*)" \
	  yosys -q -l $(BUILD)/elab/demod_$*.log -c syn/elab.tcl

# The LDPC decoder is linted and elaborated at its full lane count and at a small odd one.
LDPC_LANES ?= 96 13
LDPC_LINT_TOP = gr_lint_ldpc
LDPC_LINT_SOURCES = -f rtl/ldpc/ldpc.f rtl/ldpc/lint/$(LDPC_LINT_TOP).sv

lint-ldpc: $(addprefix lint-ldpc-,$(LDPC_LANES))

lint-ldpc-%:
	verilator --lint-only -Wall rtl/lint/waivers.vlt rtl/ldpc/lint/waivers.vlt $(LDPC_LINT_SOURCES) \
	  --top-module $(LDPC_LINT_TOP) -GLanes=$*
	slang -q -Werror -Wunassigned-variable -Wundriven-port $(LDPC_LINT_SOURCES) --top $(LDPC_LINT_TOP) \
	  -G Lanes=$*

elab-ldpc: $(addprefix elab-ldpc-,$(LDPC_LANES))

elab-ldpc-%:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=$(LDPC_LINT_TOP) ELAB_FLIST=rtl/ldpc/ldpc.f ELAB_FILES="rtl/ldpc/lint/$(LDPC_LINT_TOP).sv" \
	  ELAB_PARAMS="-G Lanes=$*" yosys -q -l $(BUILD)/elab/ldpc_$*.log -c syn/elab.tcl

test:
	python3 -m pytest -q -n auto --dist worksteal dv

FLOW_RESULTS ?= build/flow/$(TOP)/results/ihp-sg13g2/$(TOP)/base
FLOW_LOGS ?= build/flow/$(TOP)/logs/ihp-sg13g2/$(TOP)/base

# Run time and peak memory of synthesis go into the flow's log folder.
synth:
	mkdir -p $(FLOW_LOGS)
	/usr/bin/time -v -o $(FLOW_LOGS)/synth_time.log \
	  syn/run_flow.sh synth $(TOP) $(FLIST) $(wildcard rtl/lint/$(TOP).sv)
	grep -E 'Elapsed \(wall clock\)|Maximum resident set size' $(FLOW_LOGS)/synth_time.log

# Setup timing of the synthesized netlist at the slow corner, before placement
synth-timing: export DESIGN_NAME = $(TOP)
synth-timing: export TIMING_NETLIST = $(FLOW_RESULTS)/1_2_yosys.v
synth-timing: export TIMING_SDC = syn/flow/constraint.sdc
synth-timing: export TIMING_LIBS = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_bm_bist_slow_1p08V_125C.lib)
synth-timing: export TIMING_REPORT = $(BUILD)/synth_timing/$(TOP)
synth-timing: export TIMING_FANOUT_LIMIT = 32
synth-timing: export TIMING_SLACK_LIMIT = 0.5
synth-timing: export TIMING_UNITS = 10
synth-timing: export TIMING_BROADCAST_LIMIT = 1000
# The slew limit is the max_transition of the standard-cell library.
synth-timing: export TIMING_SLEW_LIMIT = 2.5
synth-timing: export TIMING_WIRE_LOAD =

synth-timing:
	mkdir -p $(BUILD)/synth_timing
	sta -no_init -exit syn/synth_timing.tcl | tee $(BUILD)/synth_timing/$(TOP).log

# Cells, area, flops and RAM bits by unit, from a hierarchical synthesis in its own flow variant
area: TOP = gr_siso_window
area:
	FLOW_VARIANT=area SYNTH_HIERARCHICAL=1 syn/run_flow.sh clean_synth $(TOP) $(FLIST)
	FLOW_VARIANT=area SYNTH_HIERARCHICAL=1 syn/run_flow.sh synth $(TOP) $(FLIST) $(wildcard rtl/lint/$(TOP).sv)
	python3 syn/area_report.py build/flow/$(TOP) $(TOP) --variant area

# FLOW_TARGET=grt stops the layout after global routing.
FLOW_TARGET ?= finish

# UNIT_CFG=gateway lays out a unit with the gateway build's configuration, and UNIT_CFG=demod a
# unit of the demodulator (with FLIST=rtl/demod/demod.f), each in the flow variant of that name.
UNIT_CFG ?= payload
PNR_VARIANT = $(if $(filter gateway demod,$(UNIT_CFG)),$(UNIT_CFG),base)

# Every layout starts from an empty flow folder, so its figures belong to one commit.
pnr:
	rm -rf $(foreach folder,logs objects reports results,build/flow/$(TOP)/$(folder)/ihp-sg13g2/$(TOP)/$(PNR_VARIANT))
	FLOW_VARIANT=$(PNR_VARIANT) syn/run_flow.sh $(FLOW_TARGET) $(TOP) $(FLIST) $(wildcard rtl/lint/$(TOP).sv)

# Layout unit by unit. The window, the exchange memory at 16 windows and the DMA are past
# 40,000 cells, so they are laid out as the units below (README, Layout).
PNR_UNITS ?= gr_siso_ctrl gr_bnd_store gr_bwd_proc gr_fwd_proc gr_llr gr_ilv_agen gr_iter_ctrl \
  gr_crc_combine gr_ext_mem gr_apb_regs gr_ctx_queue gr_job_setup gr_depuncture gr_input_mem \
  gr_out_stage gr_encoder
PNR_GATEWAY_UNITS ?= gr_apb_regs gr_job_setup gr_depuncture gr_input_mem gr_iter_ctrl \
  gr_crc_combine gr_dec_mem gr_out_stage gr_dma_desc gr_dma_rd gr_dma_wr gr_dma_status \
  gr_dma_slots gr_dma_rd_port gr_dma_wr_port
# The demodulator's acquisition and tracker are past 40,000 cells at any carrier count, so they
# are laid out as their units, and their own level (state memories, queues) is not laid out
# alone. The plan and the matched filter are laid out at the small build (syn/flow/config.mk).
# The matched filter, the correlator, the estimator and the interpolator stay past 40,000 cells
# in the flow's synthesis, because they have no smaller size and no units of their own.
PNR_DEMOD_UNITS ?= gr_dmd_regs gr_dmd_plan gr_dmd_mf gr_dmd_buf gr_dmd_acq_corr gr_dmd_acq_peak \
  gr_dmd_acq_est gr_dmd_acq_noise gr_dmd_track_sched gr_dmd_track_interp gr_dmd_track_nco \
  gr_dmd_track_timing gr_dmd_track_carrier gr_dmd_demap

# A unit whose layout stops goes on to the next one and fails the report for want of its reports.
pnr-units:
	for unit in $(PNR_UNITS); do $(MAKE) pnr TOP=$$unit || true; done
	for unit in $(PNR_GATEWAY_UNITS); do \
	  $(MAKE) pnr TOP=$$unit UNIT_CFG=gateway FLIST=rtl/gateway.f || true; \
	done
	for unit in $(PNR_DEMOD_UNITS); do \
	  $(MAKE) pnr TOP=$$unit UNIT_CFG=demod FLIST=rtl/demod/demod.f || true; \
	done
	$(MAKE) pnr-report

# PNR_STAGE=grt reports the figures after global routing.
PNR_STAGE ?= final

pnr-report:
	python3 syn/pnr_report.py --stage $(PNR_STAGE) $(PNR_UNITS) \
	  $(addsuffix :gateway,$(PNR_GATEWAY_UNITS)) $(addsuffix :demod,$(PNR_DEMOD_UNITS))

# Slack by corner of a finished layout (SLACK_STAGE=final) or of the placement after clock tree
# synthesis (SLACK_STAGE=cts), into reports/.../corner_slack_<stage>.rpt
SLACK_STAGE ?= final
pnr-slack:
	GR_SLACK_STAGE=$(SLACK_STAGE) FLOW_VARIANT=$(PNR_VARIANT) RUN_SCRIPT=$(CURDIR)/syn/flow/stage_slack.tcl \
	  syn/run_flow.sh run $(TOP) $(FLIST) $(wildcard rtl/lint/$(TOP).sv)

# Gate-level test in Icarus of TOP synthesized through its lint wrapper, the decoder at
# GATE_WINDOWS windows and the demodulator (TOP=gr_tdma_demod FLIST=rtl/demod/demod.f) at
# GATE_CARRIERS carriers with a GATE_COUNTER-bit counter, which must be a build of its testbench
GATE_WINDOWS ?= 1
GATE_CARRIERS ?= 2
GATE_COUNTER ?= 16
ifeq ($(TOP),gr_tdma_demod)
GATE_TOP = gr_lint_demod
GATE_WRAPPER = rtl/demod/lint/gr_lint_demod.sv
GATE_PARAMS = Carriers $(GATE_CARRIERS) CounterWidth $(GATE_COUNTER)
GATE_VARIANT = gate_c$(GATE_CARRIERS)_n$(GATE_COUNTER)
GATE_ARGS = $(GATE_CARRIERS) --counter-width $(GATE_COUNTER)
else
GATE_TOP = $(patsubst gr_ctc_%,gr_lint_%,$(TOP))
GATE_WRAPPER = rtl/lint/$(GATE_TOP).sv
GATE_PARAMS = Windows $(GATE_WINDOWS)
GATE_VARIANT = gate_w$(GATE_WINDOWS)
GATE_ARGS = $(GATE_WINDOWS)
endif

gate:
	FLOW_VARIANT=$(GATE_VARIANT) VERILOG_TOP_PARAMS="$(GATE_PARAMS)" \
	  syn/run_flow.sh synth $(GATE_TOP) $(FLIST) $(GATE_WRAPPER)
	python3 dv/gate/run.py $(GATE_TOP) $(GATE_ARGS) \
	  build/flow/$(GATE_TOP)/results/ihp-sg13g2/$(GATE_TOP)/$(GATE_VARIANT)/1_2_yosys.v

# Hooks filled in later, each failing until its script exists
ACCURACY_SCRIPT ?= dv/model/accuracy.py
COVERAGE_SCRIPT ?= dv/coverage/run.sh
FORMAL_SCRIPT ?= formal/run.sh
MUTANTS_SCRIPT ?= dv/mutants/run.sh

define hook
	@test -f $(1) || { echo "make $@: not yet provided ($(1) is missing)"; exit 1; }
	$(if $(filter %.py,$(1)),python3,bash) $(1) $(2)
endef

accuracy:
	$(call hook,$(ACCURACY_SCRIPT))

# ACCURACY_DEMOD_ARGS=--quick gives a short run that judges nothing.
ACCURACY_DEMOD_ARGS ?=
accuracy-demod:
	@test -f dv/demod/model/accuracy.py || { echo "make $@: dv/demod/model/accuracy.py is missing"; exit 1; }
	python3 dv/demod/model/accuracy.py $(ACCURACY_DEMOD_ARGS)

# Each estimate of the acquisition replaced by its true value, and each tracker loop held, on
# reduced frame counts (LOSS_BUDGET_DEMOD_ARGS, for example --frames 100 --jobs 2)
LOSS_BUDGET_DEMOD_ARGS ?=
loss-budget-demod:
	@test -f dv/demod/model/loss_budget.py || { echo "make $@: dv/demod/model/loss_budget.py is missing"; exit 1; }
	python3 dv/demod/model/loss_budget.py $(LOSS_BUDGET_DEMOD_ARGS)

# ACCURACY_LDPC_ARGS=--quick gives a short run that judges nothing.
ACCURACY_LDPC_ARGS ?=
accuracy-ldpc:
	@test -f dv/ldpc/model/accuracy.py || { echo "make $@: dv/ldpc/model/accuracy.py is missing"; exit 1; }
	python3 dv/ldpc/model/accuracy.py $(ACCURACY_LDPC_ARGS)

coverage:
	$(call hook,$(COVERAGE_SCRIPT))

# Every test of make test, model tests included, in one pass with coverage on, which passes only
# when every test passes and the coverage targets are met (CI)
.PHONY: test-coverage
test-coverage:
	$(call hook,$(COVERAGE_SCRIPT),dv)

formal:
	$(call hook,$(FORMAL_SCRIPT))

# The rows of every block's table in one pool
mutants:
	$(call hook,$(MUTANTS_SCRIPT))

VERIBLE_FLAGS = --indentation_spaces=2 --wrap_spaces=4 --port_declarations_indentation=indent \
  --formal_parameters_indentation=indent --named_parameter_indentation=indent \
  --named_port_indentation=indent --column_limit=100

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace rtl/*.sv rtl/demod/*.sv rtl/ldpc/*.sv

timing-acs:
	syn/acs/run.sh
