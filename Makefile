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
# FM_UNIT synthesizes one unit of fm_mlse alone, at the configuration of FM_BUILD. It also takes
# fm_est_rls_lane, one RLS lane of fm_est, whose default parameter is the large build's pool
FM_UNIT ?=
FM_DESIGN = $(if $(FM_UNIT),$(FM_UNIT),fm_mlse_$(FM_BUILD))
ORFS_WORK = $(CURDIR)/build/orfs/$(FM_BUILD)$(if $(FM_UNIT),_$(FM_UNIT))
# The large fm_est is synthesized with its RLS lanes as black boxes and timed with the netlist of
# the lane's own run linked in
FM_LINK_NETLISTS = $(if $(filter fm_est_large,$(FM_DESIGN)_$(FM_BUILD)),\
  $(CURDIR)/build/orfs/$(FM_BUILD)_fm_est_rls_lane/results/asap7/fm_est_rls_lane/base/1_2_yosys.v)
# Black boxes of the run. Their instances lose their parameters so that OpenSTA can read the
# netlist, and the flow stops at its netlist, because OpenROAD's database needs a LEF for a box
FM_BLACKBOXES = $(if $(filter fm_est_large,$(FM_DESIGN)_$(FM_BUILD)),fm_est_rls_lane)
ORFS_RESULTS = $(ORFS_WORK)/results/asap7/$(FM_DESIGN)/base
ORFS_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk FM_ROOT=$(CURDIR) FM_BUILD=$(FM_BUILD) \
            FM_DESIGN=$(FM_DESIGN) WORK_HOME=$(ORFS_WORK)

.PHONY: all lint elab test format format-check mutants synth pnr coverage formal clean check-tops stats storage \
  memories xstart gatesim pnr-check timing-buffered boundary-check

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

# Flop and RAM bits per unit of one build, without technology mapping, not run in CI
storage:
	@mkdir -p build/storage
	FM_BUILD=$(FM_BUILD) yosys -q -c syn/unit_storage.tcl >build/storage/$(FM_BUILD).log 2>&1 || \
	  { tail -20 build/storage/$(FM_BUILD).log; exit 1; }
	@sed -n '/^array above/p; /^----/,$$p' build/storage/$(FM_BUILD).log >build/storage/$(FM_BUILD).txt
	@grep -q '^total' build/storage/$(FM_BUILD).txt || { echo "storage: no table in build/storage/$(FM_BUILD).log"; exit 1; }
	@cat build/storage/$(FM_BUILD).txt

# Inferred memories of one build against the flow's limit, with the flow's own report, not run in CI
memories:
	@[[ -n "$${FLOW_HOME:-}" && -d "$${FLOW_HOME}" ]] || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p build/memories
	FM_BUILD=$(FM_BUILD) yosys -q -c syn/memory_check.tcl >build/memories/$(FM_BUILD).log 2>&1 || \
	  { tail -20 build/memories/$(FM_BUILD).log; exit 1; }
	python3 $$FLOW_HOME/scripts/mem_dump.py --max-bits 4096 build/memories/$(FM_BUILD).json \
	  >build/memories/$(FM_BUILD).txt || { tail -8 build/memories/$(FM_BUILD).txt; exit 1; }
	@sed -n '/^Summary/,$$p' build/memories/$(FM_BUILD).txt

# Layout flow, not run in CI. A unit laid out alone (FM_UNIT) has no top-level case, so its
# make pnr reads the flow's reports without the netlist test.
synth pnr:
	@[[ -n "$${FLOW_HOME:-}" && -d "$${FLOW_HOME}" ]] || { echo "FLOW_HOME is not set"; exit 1; }
	@[[ -f rtl/fm_mlse_$(FM_BUILD).sv ]] || { echo "rtl/fm_mlse_$(FM_BUILD).sv does not exist yet"; exit 1; }
	@[[ -z "$(FM_UNIT)" || "$(FM_UNIT)" == fm_est_rls_lane ]] || grep -qE '^  $(FM_UNIT)( #\(| u_)' rtl/fm_mlse.sv || \
	  { echo "FM_UNIT must name a unit that fm_mlse instantiates, or fm_est_rls_lane"; exit 1; }
	@[[ -z "$(FM_BLACKBOXES)" || $@ == synth ]] || { echo "$(FM_DESIGN) has black boxes and cannot be laid out"; exit 1; }
	$(if $(FM_BLACKBOXES),$(MAKE) -C $$FLOW_HOME $(ORFS_ARGS) $(ORFS_RESULTS)/1_2_yosys.v)
	$(if $(FM_BLACKBOXES),python3 syn/unbox_params.py $(ORFS_RESULTS)/1_2_yosys.v $(FM_BLACKBOXES))
	$(if $(FM_BLACKBOXES),,$(MAKE) -C $$FLOW_HOME $(ORFS_ARGS) $(if $(filter synth,$@),synth,finish))
	@for netlist in $(FM_LINK_NETLISTS); do [[ -f $$netlist ]] || { echo "$$netlist is missing, run its unit first"; exit 1; }; done
	$(if $(filter synth,$@),FM_LIBS="$$($(MAKE) -s -C $$FLOW_HOME $(ORFS_ARGS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  FM_NETLIST=$(ORFS_WORK)/results/asap7/$(FM_DESIGN)/base/1_2_yosys.v FM_TOP=$(FM_DESIGN) \
	  FM_LINK_NETLISTS="$(strip $(FM_LINK_NETLISTS))" FM_SDC=syn/constraint.sdc sta -no_init -no_splash -exit syn/timing.tcl >$(ORFS_WORK)/timing_wc.rpt)
	$(if $(filter synth,$@),$(MAKE) timing-buffered)
	$(if $(filter pnr,$@),$(MAKE) -k pnr-check $(if $(FM_UNIT),,gatesim))

# WC timing of the synthesized netlist after the buffering that placement adds, and for a unit
# the internal delay at each of its ports
timing-buffered:
	@[[ -z "$(FM_UNIT)" ]] || rm -f $(ORFS_WORK)/port_timing.tsv
	@for netlist in $(FM_LINK_NETLISTS); do [[ -f $$netlist ]] || { echo "$$netlist is missing, run its unit first"; exit 1; }; done
	@FM_LIBS="$$($(MAKE) -s -C $$FLOW_HOME $(ORFS_ARGS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  FM_LEFS="$$($(MAKE) -s -C $$FLOW_HOME $(ORFS_ARGS) print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS | \
	    sed 's/^[A-Z_]*: //' | tr '\n' ' ')" \
	  FM_NETLIST=$(ORFS_WORK)/results/asap7/$(FM_DESIGN)/base/1_2_yosys.v FM_TOP=$(FM_DESIGN) \
	  FM_LINK_NETLISTS="$(strip $(FM_LINK_NETLISTS))" FM_SDC=syn/constraint.sdc $(if $(FM_UNIT),FM_PORT_REPORT=$(ORFS_WORK)/port_timing.tsv) \
	  openroad -no_init -no_splash -exit syn/buffered_timing.tcl \
	  >$(ORFS_WORK)/timing_buffered.rpt 2>&1 || { tail -5 $(ORFS_WORK)/timing_buffered.rpt; exit 1; }
	@grep -q '^worst slack max' $(ORFS_WORK)/timing_buffered.rpt || \
	  { echo "timing-buffered: no worst slack in $(ORFS_WORK)/timing_buffered.rpt"; exit 1; }
	@[[ -z "$(FM_UNIT)" ]] || grep -qx end $(ORFS_WORK)/port_timing.tsv || \
	  { echo "timing-buffered: $(ORFS_WORK)/port_timing.tsv is incomplete"; exit 1; }

# Setup timing across the unit boundaries of fm_mlse from the port reports of the unit runs of
# FM_BUILD, not run in CI. BOUNDARY_UNITS=fm_a,fm_b checks the connections among those units
# alone and always fails, because it is not the whole check.
boundary-check:
	@mkdir -p build/boundary
	FM_BUILD=$(FM_BUILD) yosys -q -c syn/unit_connections.tcl >build/boundary/$(FM_BUILD).log 2>&1 || \
	  { tail -20 build/boundary/$(FM_BUILD).log; exit 1; }
	@python3 syn/boundary_check.py --build $(FM_BUILD) --connections build/boundary/$(FM_BUILD).json \
	  $(if $(BOUNDARY_UNITS),--units $(BOUNDARY_UNITS))

# Release checks after the flow, not run in CI. xstart starts the RTL from X in Icarus, gatesim
# does the same and replays one case on the flow's netlist, or with FM_UNIT runs the unit's own
# testbench and a start from X on its routed netlist (GATE_NETLIST to name another netlist), and
# pnr-check reads the reports of a finished make pnr.
xstart:
	@syn/gate_sim.sh rtl $(FM_BUILD)

gatesim:
	@syn/gate_sim.sh netlist $(FM_BUILD) "$(FM_UNIT)" "$(GATE_NETLIST)"

pnr-check:
	@python3 syn/pnr_check.py --build $(FM_BUILD) --work $(ORFS_WORK) --design $(FM_DESIGN) \
	  --corners $(shell sed -n "s/^export CORNERS *= *//p" syn/config.mk)

# Line, branch and cover point coverage of every Verilator test
coverage:
	@python3 scripts/coverage.py

# SymbiYosys proofs at small sizes: name:file:task, the file in dv/formal, - for no task
FORMAL_PROOFS := \
  acs_train_step_coded:fm_acs:train_step_coded \
  acs_owner:fm_acs:owner \
  acs_spread_step_four_states:fm_acs:spread_step_four_states \
  survivor_buf_small:fm_survivor_buf:small \
  survivor_buf_ram_small:fm_survivor_buf:ram_small \
  acs_owner_two_columns:fm_acs:owner_two_columns \
  acs_spread_step_coded:fm_acs:spread_step_coded \
  ingress_accounting:fm_ingress:accounting \
  survivor_buf_timing_small_full:fm_survivor_buf:timing_small_full \
  survivor_buf_ffe_stage_small:fm_survivor_buf:ffe_stage_small \
  sched_spacing_tiny:fm_sched:spacing_tiny \
  survivor_buf_two_columns:fm_survivor_buf:two_columns \
  est_rls_owner_four_lanes:fm_est_rls:owner_four_lanes \
  timing_owner:fm_timing:owner \
  est_owner:fm_est:owner \
  smu_owner:fm_smu:owner \
  est_rls_owner:fm_est_rls:owner \
  ingress_order:fm_ingress:order \
  sched_spacing_small:fm_sched:spacing_small \
  phase_owner:fm_phase:owner \
  ffe_owner:fm_ffe:owner \
  ffe_owner_two_columns:fm_ffe:owner_two_columns \
  sched_fairness_small:fm_sched:fairness_small
FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(word 1,$(subst :, ,$(p))))

# Every task has a wall-clock limit, and a task that ends without a result fails. A task listed
# in dv/known_issues.list gets the shorter limit and is reported as known instead of failing.
FORMAL_TIMEOUT ?= 1800
FORMAL_KNOWN_TIMEOUT ?= 300

formal:
	@rm -f $(FORMAL_NAMES:%=build/formal/%.result)
	@$(MAKE) -j$${FORMAL_JOBS:-8} -k $(FORMAL_NAMES:%=formal.%) || true
	@failed=0; known=0; \
	for name in $(FORMAL_NAMES); do \
	  [[ -f build/formal/$$name.result ]] || echo "FAIL  $$name: no result" >build/formal/$$name.result; \
	  if grep -q '^PASS' build/formal/$$name.result; then \
	    cat build/formal/$$name.result; \
	  elif grep -q "^$$name " dv/known_issues.list; then \
	    known=$$((known + 1)); sed 's/^FAIL /KNOWN/' build/formal/$$name.result; \
	  else \
	    failed=$$((failed + 1)); cat build/formal/$$name.result; \
	  fi; \
	done; \
	total=$$(sed -n -E 's/.*, ([0-9]+) s[,)].*/\1/p' $(FORMAL_NAMES:%=build/formal/%.result) | \
	  awk '{ sum += $$1 } END { print sum + 0 }'); \
	echo "formal: $$known known issues, $$failed failed, $$total s of task time in all"; \
	[[ $$failed -eq 0 ]]

# One proof. The kind comes from the file: prove mode is unbounded, bmc states its depth.
formal.%:
	@proof=$$(printf '%s\n' $(FORMAL_PROOFS) | grep "^$*:"); \
	file=dv/formal/$$(cut -d: -f2 <<<"$$proof").sby; \
	task=$$(cut -d: -f3 <<<"$$proof"); [[ $$task == - ]] && task=; \
	mode=$$(sed -n -E "s/^($${task:-none}: *)?mode +//p" $$file | tail -1); \
	depth=$$(sed -n -E "s/^($${task:-none}: *)?depth +//p" $$file | tail -1); \
	if [[ $$mode == prove ]]; then kind=proof; else kind="bounded, depth $$depth"; fi; \
	limit=$(FORMAL_TIMEOUT); grep -q "^$* " dv/known_issues.list && limit=$(FORMAL_KNOWN_TIMEOUT); \
	mkdir -p build/formal; rm -rf build/formal/$*; start=$$(date +%s); \
	timeout -k 20 $$limit sby -f -d build/formal/$* $$file $$task >build/formal/$*.log 2>&1 || true; \
	took="$$(( $$(date +%s) - start )) s"; \
	status=$$(awk '{ print $$1; exit }' build/formal/$*/status 2>/dev/null || true); \
	if [[ $$status == PASS ]]; then \
	  echo "PASS  $* ($$kind, $$took)" >build/formal/$*.result; \
	else \
	  echo "FAIL  $* ($$kind, $$took, limit $$limit s): $${status:-no status}, see build/formal/$*/logfile.txt" >build/formal/$*.result; \
	fi

clean:
	rm -rf build
