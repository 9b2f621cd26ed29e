# Fennimore-MLSE build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --output-sync=target --no-print-directory

BUILDS := large small
TOPS_large := $(shell scripts/tops.sh large 2>/dev/null)
TOPS_small := $(shell scripts/tops.sh small 2>/dev/null)
LINT_TARGETS := $(foreach b,$(BUILDS),$(addprefix lint.$(b).,$(TOPS_$(b))))
ELAB_TARGETS := $(foreach b,$(BUILDS),$(addprefix elab.$(b).,$(TOPS_$(b))))
SV_SOURCES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

FM_BUILD ?= large
ORFS_WORK = $(CURDIR)/build/orfs/$(FM_BUILD)

.PHONY: all lint elab test format format-check mutants synth pnr coverage formal clean check-tops

all: lint elab test

# CI checks
check-tops:
	@for build in $(BUILDS); do \
	  tops=$$(scripts/tops.sh $$build); \
	  [[ -n $$tops ]] || { echo "no tops found for the $$build build"; exit 1; }; \
	done

lint: check-tops $(LINT_TARGETS)

lint.%: check-tops
	@scripts/lint.sh $(word 1,$(subst ., ,$*)) $(word 2,$(subst ., ,$*))

elab: check-tops $(ELAB_TARGETS)

elab.%: check-tops
	@scripts/elab.sh $(word 1,$(subst ., ,$*)) $(word 2,$(subst ., ,$*))

test:
	@scripts/run_tests.sh

# Style
format:
	verible-verilog-format --inplace $(SV_SOURCES)

format-check:
	verible-verilog-format --verify --inplace $(SV_SOURCES)

# Mutant table
mutants:
	python3 scripts/mutants.py run

# Layout flow, not run in CI
synth pnr:
	@[[ -n "$${FLOW_HOME:-}" && -d "$${FLOW_HOME}" ]] || { echo "FLOW_HOME is not set"; exit 1; }
	@[[ -f rtl/fm_mlse_$(FM_BUILD).sv ]] || { echo "rtl/fm_mlse_$(FM_BUILD).sv does not exist yet"; exit 1; }
	@[[ -f syn/fm_ram_macros.sv ]] || { echo "syn/fm_ram_macros.sv does not exist yet, see syn/README.rst"; exit 1; }
	$(MAKE) -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk FM_ROOT=$(CURDIR) \
	  FM_BUILD=$(FM_BUILD) WORK_HOME=$(ORFS_WORK) $(if $(filter synth,$@),synth,finish)

# Not yet provided, so they fail
coverage formal:
	@echo "make $@: not yet provided"
	@exit 1

clean:
	rm -rf build
