SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

BUILD ?= build
LINT_FLIST ?= rtl/payload.f
TOP ?= gr_ctc_payload
FLIST ?= rtl/payload.f

export TMPDIR := /tmp

.PHONY: lint elab test synth pnr accuracy coverage formal mutants format timing-acs

# The payload build is linted and elaborated at each of these window counts.
LINT_WINDOWS ?= 1 8
LINT_TOP = gr_lint_payload
LINT_SOURCES = -f $(LINT_FLIST) rtl/lint/$(LINT_TOP).sv

lint: $(addprefix lint-w,$(LINT_WINDOWS))

lint-w%:
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(LINT_SOURCES) --top-module $(LINT_TOP) -GWindows=$*
	slang -q -Werror -Wunassigned-variable -Wundriven-port $(LINT_SOURCES) --top $(LINT_TOP) -G Windows=$*

elab: $(addprefix elab-w,$(LINT_WINDOWS))

elab-w%:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=$(LINT_TOP) ELAB_FLIST=$(LINT_FLIST) ELAB_FILES="rtl/lint/$(LINT_TOP).sv" ELAB_PARAMS="-G Windows=$*" \
	  yosys -q -l $(BUILD)/elab/w$*.log -c syn/elab.tcl

test:
	python3 -m pytest -q -n auto dv

synth:
	syn/run_flow.sh synth $(TOP) $(FLIST) $(wildcard rtl/lint/$(TOP).sv)

pnr:
	syn/run_flow.sh finish $(TOP) $(FLIST) $(wildcard rtl/lint/$(TOP).sv)

# Hooks filled in later, each failing until its script exists
ACCURACY_SCRIPT ?= dv/model/accuracy.py
COVERAGE_SCRIPT ?= dv/coverage/run.sh
FORMAL_SCRIPT ?= formal/run.sh
MUTANTS_SCRIPT ?= dv/mutants/run.sh

define hook
	@test -f $(1) || { echo "make $@: not yet provided ($(1) is missing)"; exit 1; }
	$(if $(filter %.py,$(1)),python3,bash) $(1)
endef

accuracy:
	$(call hook,$(ACCURACY_SCRIPT))

coverage:
	$(call hook,$(COVERAGE_SCRIPT))

formal:
	$(call hook,$(FORMAL_SCRIPT))

mutants:
	$(call hook,$(MUTANTS_SCRIPT))

VERIBLE_FLAGS = --indentation_spaces=2 --wrap_spaces=4 --port_declarations_indentation=indent \
  --formal_parameters_indentation=indent --named_parameter_indentation=indent \
  --named_port_indentation=indent --column_limit=100

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace rtl/*.sv

timing-acs:
	syn/acs/run.sh
