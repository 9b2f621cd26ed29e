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
ORFS_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk FM_ROOT=$(CURDIR) FM_BUILD=$(FM_BUILD) WORK_HOME=$(ORFS_WORK)

.PHONY: all lint elab test format format-check mutants synth pnr coverage formal clean check-tops stats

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
	python3 scripts/mutants.py run $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# Statistical figures on the models, not run in CI (STATS_ARGS=--quick for the short run)
stats:
	python3 dv/model/stats.py $(STATS_ARGS)

# Layout flow, not run in CI
synth pnr:
	@[[ -n "$${FLOW_HOME:-}" && -d "$${FLOW_HOME}" ]] || { echo "FLOW_HOME is not set"; exit 1; }
	@[[ -f rtl/fm_mlse_$(FM_BUILD).sv ]] || { echo "rtl/fm_mlse_$(FM_BUILD).sv does not exist yet"; exit 1; }
	$(MAKE) -C $$FLOW_HOME $(ORFS_ARGS) $(if $(filter synth,$@),synth,finish)
	$(if $(filter synth,$@),FM_LIBS="$$($(MAKE) -s -C $$FLOW_HOME $(ORFS_ARGS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  FM_NETLIST=$(ORFS_WORK)/results/asap7/fm_mlse_$(FM_BUILD)/base/1_2_yosys.v FM_TOP=fm_mlse_$(FM_BUILD) \
	  FM_SDC=syn/constraint.sdc sta -no_init -no_splash -exit syn/timing.tcl >$(ORFS_WORK)/timing_wc.rpt)

# Line, branch and cover point coverage of every Verilator test
coverage:
	@python3 scripts/coverage.py

# SymbiYosys proofs at small sizes: name:file:task, the file in dv/formal, - for no task
FORMAL_PROOFS := \
  survivor_buf_small:fm_survivor_buf:small \
  survivor_buf_two_columns:fm_survivor_buf:two_columns \
  sched_fairness_small:fm_sched:fairness_small \
  sched_spacing_small:fm_sched:spacing_small \
  sched_spacing_tiny:fm_sched:spacing_tiny \
  ingress_accounting:fm_ingress:accounting \
  ingress_order:fm_ingress:order \
  acs_spread_step:fm_acs:spread_step \
  acs_spread_step_coded:fm_acs:spread_step_coded \
  acs_owner:fm_acs:owner \
  acs_owner_two_columns:fm_acs:owner_two_columns \
  est_owner:fm_est:owner \
  ffe_owner:fm_ffe:owner \
  est_rls_owner:fm_est_rls:owner \
  est_rls_owner_four_lanes:fm_est_rls:owner_four_lanes \
  phase_owner:fm_phase:owner \
  smu_owner:fm_smu:owner
FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(word 1,$(subst :, ,$(p))))

formal:
	@rm -f $(FORMAL_NAMES:%=build/formal/%.result)
	@$(MAKE) -j$${FORMAL_JOBS:-8} -k $(FORMAL_NAMES:%=formal.%) || true
	@failed=0; \
	for name in $(FORMAL_NAMES); do \
	  [[ -f build/formal/$$name.result ]] || echo "FAIL  $$name: no result" >build/formal/$$name.result; \
	  cat build/formal/$$name.result; \
	  grep -q '^PASS' build/formal/$$name.result || failed=$$((failed + 1)); \
	done; \
	echo "formal: $$failed failed"; \
	[[ $$failed -eq 0 ]]

# One proof. The kind comes from the file: prove mode is unbounded, bmc states its depth.
formal.%:
	@proof=$$(printf '%s\n' $(FORMAL_PROOFS) | grep "^$*:"); \
	file=dv/formal/$$(cut -d: -f2 <<<"$$proof").sby; \
	task=$$(cut -d: -f3 <<<"$$proof"); [[ $$task == - ]] && task=; \
	mode=$$(sed -n -E "s/^($${task:-none}: *)?mode +//p" $$file | tail -1); \
	depth=$$(sed -n -E "s/^($${task:-none}: *)?depth +//p" $$file | tail -1); \
	if [[ $$mode == prove ]]; then kind=proof; else kind="bounded, depth $$depth"; fi; \
	mkdir -p build/formal; \
	sby -f -d build/formal/$* $$file $$task >build/formal/$*.log 2>&1 || true; \
	status=$$(awk '{ print $$1; exit }' build/formal/$*/status 2>/dev/null); \
	if [[ $$status == PASS ]]; then \
	  echo "PASS  $* ($$kind)" >build/formal/$*.result; \
	else \
	  echo "FAIL  $* ($$kind): $${status:-no status}, see build/formal/$*/logfile.txt" >build/formal/$*.result; \
	fi

clean:
	rm -rf build
