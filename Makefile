SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1800

# DESIGN
TOP := tic_top
BUILDS := large small
RTL_F_large ?= rtl/tic_large.f
RTL_F_small ?= rtl/tic_small.f
LINT_WAIVERS := rtl/lint_waivers.vlt
FAKERAM_MODELS := dv/tb/tic_fakeram_models.sv
MACROS := +define+TIC_ASAP7_MACROS

# TESTBENCH
TB_DIR ?= dv/tb
TB_TOP := tic_tb_top
TB_WAIVERS := $(TB_DIR)/tb_waivers.vlt
TB_PKGS = $(sort $(wildcard $(TB_DIR)/*_pkg.sv))
TB_SRCS = $(TB_PKGS) $(filter-out $(TB_PKGS),$(sort $(wildcard $(TB_DIR)/*.sv)))
TESTS ?= dv/tests.list
THEORY ?= dv/python/tic_theory.py

# Verilator writes the C++ and the compile runs as a sub-make, so that builds started together share
# the job slots of one make -j. OUTPUT_GROUPS sets how many compile units the small files are gathered
# into, and OUTPUT_SPLIT cuts the large build's model files, up to 3.5 MB at the default 20000, to
# about 1.6 MB, so that no one compile holds up the build.
OUTPUT_GROUPS ?= 8
OUTPUT_SPLIT ?= 8000
PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
TB_COMPILE = +$(MAKE) --no-print-directory $(PARALLEL) -C $(1) -f V$(TB_TOP).mk $(SIM_OPT) >> $(1)/build.log 2>&1 \
	|| { cat $(1)/build.log; echo "$(2) failed"; exit 1; }

# Mutant builds compile with -O0, which builds four times faster and runs the short tests they need
# in about as much time as it saves.
SIM_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1
VERILATOR_FLAGS = --timing --assert --x-assign unique --x-initial unique --timescale 1ns/1ps -j $(JOBS)
VERILATOR_SIM = verilator --binary $(VERILATOR_FLAGS) -MAKEFLAGS "$(SIM_OPT)"
VERILATOR_GEN = verilator --cc --exe --main $(VERILATOR_FLAGS) --output-groups $(OUTPUT_GROUPS) \
	--output-split $(OUTPUT_SPLIT) --output-split-cfuncs $(OUTPUT_SPLIT)
# A unique case keeps its default arm, so that an unexpected select value still has a defined
# result in synthesis and in four-state simulation.
SLANG_WARNINGS := -Wextra -Wunassigned-variable -Wundriven-port -Wno-case-redundant-default -Werror
YOSYS := TMPDIR=/tmp yosys -q

FORMAT_SRCS = $(sort $(wildcard rtl/*.sv rtl/*.svh $(TB_DIR)/*.sv $(TB_DIR)/*.svh))

# CONTINUOUS INTEGRATION
# The targets run in lanes side by side. A lane is a comma-separated list of targets that run one
# after another, each with CI_JOBS jobs. Every target runs even after a failure, so one run reports
# all of them. A target's output is printed when it ends, with its result and time. The compiled
# objects of a target are deleted when it ends, because the simulators of all targets together fill
# several GB.
CI_LANES ?= test mutants unit,coverage,lint formal,elab,pnr-report-check
CI_JOBS ?= $(JOBS)
comma := ,
empty :=
space := $(empty) $(empty)
CI_TARGETS = $(subst $(comma),$(space),$(CI_LANES))
TIDY_test := $(BUILD)/tb
TIDY_coverage := $(BUILD)/coverage
TIDY_unit := $(BUILD)/unit
TIDY_formal := $(BUILD)/formal
TIDY_mutants := $(BUILD)/mutants

.PHONY: ci tidy-objects lint elab test unit theory theory-quick fir format format-check mutants formal synth pnr \
	pnr-report-check gls clean $(addprefix synth-,$(BUILDS)) $(addprefix pnr-,$(BUILDS)) $(addprefix lint-,$(BUILDS)) \
	$(addprefix elab-,$(BUILDS)) $(addprefix tb-,$(BUILDS)) $(addprefix tb-macros-,$(BUILDS))

ci:
	@mkdir -p $(BUILD)/ci; rm -f $(BUILD)/ci/*; start=$$(date +%s); \
	df -h $(BUILD) | tail -n 1 | awk '{ print "disk free at start: " $$4 }'; \
	for lane in $(CI_LANES); do \
	  for target in $${lane//,/ }; do \
	    target_start=$$(date +%s); out=$(BUILD)/ci/$$target.out; echo "=== make $$target started"; \
	    if { TIMEFORMAT=%0U+%0S; time $(MAKE) --no-print-directory $$target JOBS=$(CI_JOBS) > $$out 2>&1; } \
	      2> $$out.cpu; then result=passed; else result=FAILED; echo $$target >> $(BUILD)/ci/failed; fi; \
	    echo "=== make $$target $$result in $$(( $$(date +%s) - target_start )) s" \
	      "(cpu $$(( $$(tail -n 1 $$out.cpu) )) s)" >> $$out; \
	    $(MAKE) --no-print-directory tidy-objects TIDY=$$target >> $$out 2>&1 || true; \
	    flock $(BUILD)/ci/print.lock sh -c "echo '=== make $$target'; cat $$out"; \
	  done & \
	done; \
	wait; \
	cpu=0; for file in $(BUILD)/ci/*.cpu; do cpu=$$(( cpu + $$(tail -n 1 $$file) )); done; \
	echo "=== all targets in $$(( $$(date +%s) - start )) s (cpu $$cpu s)"; \
	for target in $(CI_TARGETS); do grep -h "^=== make $$target " $(BUILD)/ci/$$target.out; done; \
	if [ -s $(BUILD)/ci/failed ]; then echo "ci failed:" $$(cat $(BUILD)/ci/failed); exit 1; fi; \
	echo "ci passed"

# Objects of one target (TIDY), or of the whole build folder
TIDY_DIR = $(if $(TIDY),$(TIDY_$(TIDY)),$(BUILD))

tidy-objects:
	@if [ -n "$(TIDY_DIR)" ] && [ -d "$(TIDY_DIR)" ]; then \
	  find $(TIDY_DIR) -path $(BUILD)/venv -prune -o -type f \( -name '*.o' -o -name '*.a' -o -name '*.d' \
	    -o -name '*.cpp' -o -name '*.h' -o -name '*.gch' \) -print0 | xargs -0 -r rm -f; \
	fi
	@df -h $(BUILD) | tail -n 1 | awk '{ print "disk free: " $$4 }'

# LINT
lint: $(addprefix lint-,$(BUILDS))
	$(PYTHON) scripts/gen_fir.py --check

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_F_$*)
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) $(MACROS) -f $(RTL_F_$*) $(FAKERAM_MODELS)
	slang $(SLANG_WARNINGS) --top $(TOP) -f $(RTL_F_$*)
	slang $(SLANG_WARNINGS) --top $(TOP) $(MACROS) -f $(RTL_F_$*) $(FAKERAM_MODELS)

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	TIC_FILELIST=$(RTL_F_$*) TIC_TOP=$(TOP) TIC_ELAB_NETLIST=$(BUILD)/elab/$*.il \
	  $(YOSYS) -l $(BUILD)/elab/$*.log -c syn/elab.tcl \
	  || { echo "elab $* failed, see $(BUILD)/elab/$*.log"; exit 1; }

# SIMULATION
# One run also goes through the macro models behind the RAM wrappers, which the list's builds
# replace by behavioral arrays.
MACRO_RUN := cal_experiment1 1

# The three builds and the theory check share the job slots.
test:
	@$(MAKE) --no-print-directory $(PARALLEL) theory-quick $(addprefix tb-,$(BUILDS)) tb-macros-small
	@status=0; \
	BUILD=$(BUILD) JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_tests.sh $(TESTS) || status=1; \
	BUILD=$(BUILD) TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_tests.sh --one macros-small $(MACRO_RUN) || status=1; \
	exit $$status

theory-quick:
	$(PYTHON) $(THEORY) --quick --workers $(JOBS)

# Unit testbenches of the hardest units, both builds
unit:
	BUILD=$(BUILD) JOBS=$(JOBS) scripts/run_units.sh

theory:
	$(PYTHON) $(THEORY)

$(addprefix tb-,$(BUILDS)): tb-%:
	@mkdir -p $(BUILD)/tb/$*
	$(VERILATOR_GEN) --top-module $(TB_TOP) --Mdir $(BUILD)/tb/$* \
	  $(LINT_WAIVERS) $(TB_WAIVERS) -f $(RTL_F_$*) +incdir+$(TB_DIR) $(TB_SRCS) \
	  > $(BUILD)/tb/$*/build.log 2>&1 \
	  || { cat $(BUILD)/tb/$*/build.log; echo "testbench build $* failed"; exit 1; }
	$(if $(REUSE_FROM),$(PYTHON) scripts/mutants.py reuse $(REUSE_FROM) $(BUILD)/tb/$* >> $(BUILD)/tb/$*/build.log)
	$(call TB_COMPILE,$(BUILD)/tb/$*,testbench build $*)

# The macro builds sit where scripts/run_tests.sh looks for a build named macros-small or
# macros-large. They run one short test, so they compile without optimization.
$(addprefix tb-macros-,$(BUILDS)): SIM_OPT = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
$(addprefix tb-macros-,$(BUILDS)): tb-macros-%:
	@mkdir -p $(BUILD)/tb/macros-$*
	$(VERILATOR_GEN) --top-module $(TB_TOP) --Mdir $(BUILD)/tb/macros-$* \
	  $(LINT_WAIVERS) $(TB_WAIVERS) $(MACROS) -f $(RTL_F_$*) +incdir+$(TB_DIR) $(TB_SRCS) \
	  > $(BUILD)/tb/macros-$*/build.log 2>&1 \
	  || { cat $(BUILD)/tb/macros-$*/build.log; echo "testbench build macros-$* failed"; exit 1; }
	$(call TB_COMPILE,$(BUILD)/tb/macros-$*,testbench build macros-$*)

# LONG RMSE RUNS
# Outside CI. Each skew RMSE test runs RMSE_FRAMES frames and prints, per group, its figures at 2^17
# frames and the first multiple of 2^14 frames from which the eq. (15) RMSE stays at or below 0.002 Ts
# (held_from, residual_held_from, -1 when never). Its own check at 2^17 frames still fails where the
# target is missed there, so this target fails only on a run without a summary or with a scoreboard
# mismatch. RMSE_ARGS adds plusargs to every run, for example other tracker weights.
RMSE_FRAMES ?= 1048576
RMSE_SEEDS ?= 1
RMSE_RUNS ?= small:cal_rmse_dual small:cal_rmse_single large:cal_rmse_dual large:cal_rmse_single
RMSE_ARGS ?=

.PHONY: rmse-long

rmse-long:
	@$(MAKE) --no-print-directory $(PARALLEL) tb-small tb-large
	@mkdir -p $(BUILD)/rmse; list=$(BUILD)/rmse/rmse-long.list; \
	for run in $(RMSE_RUNS); do for seed in $(RMSE_SEEDS); do \
	  echo "$${run/:/ } $$seed $(strip +FRAMES=$(RMSE_FRAMES) $(RMSE_ARGS))"; done; done > $$list; \
	BUILD=$(BUILD) JOBS=$(JOBS) TEST_TIMEOUT=0 scripts/run_tests.sh $$list || true; \
	status=0; while read -r line; do \
	  log=$(BUILD)/test/$$(scripts/run_tests.sh --name $$line).log; \
	  grep -h "SUMMARY rmse" $$log || { echo "no RMSE summary in $$log"; status=1; }; \
	  grep -q "^\[SB\].* 0 mismatches,.*model errors 0," $$log || { echo "scoreboard failed, see $$log"; status=1; }; \
	done < $$list; exit $$status

# REGRESSION
# Outside CI. The calibration runs of the CI list and every line of REGRESS_LIST (the RMSE seeds and
# the long runs), on both builds. It prints every SUMMARY line, the misses
# per build and mode, and a table of every run that failed or is known, and fails on a failed run
# that is not marked known.
REGRESS_LIST ?= dv/regress.list
REGRESS_TESTS := cal_spurs_single cal_spurs_dual cal_rmse_single cal_rmse_dual cal_corners_single \
	cal_corners_dual cal_corner_end cal_switch_back cal_midway track_drift_single track_drift_dual
REGRESS_TIMEOUT ?= 7200

.PHONY: regress

regress:
	@$(MAKE) --no-print-directory $(PARALLEL) tb-small tb-large
	@mkdir -p $(BUILD)/regress; calibration=$(BUILD)/regress/calibration.list; \
	grep -E '^(known\s+)?\S+\s+($(subst $(space),|,$(REGRESS_TESTS)))\s' $(TESTS) > $$calibration \
	  || { echo "no calibration runs in $(TESTS)"; exit 1; }; \
	status=0; BUILD=$(BUILD) JOBS=$(JOBS) TEST_TIMEOUT=$(REGRESS_TIMEOUT) RESULTS=regress \
	  scripts/run_tests.sh $$calibration $(REGRESS_LIST) || status=1; \
	$(PYTHON) scripts/regress_report.py --build $(BUILD) $(BUILD)/test/results_regress.txt || status=1; \
	exit $$status

# ERROR BUDGET
# Outside CI. Reruns the blind spur misses with +BUDGET and BUDGET_ARGS (for example +TRUTH_OG or
# +TRUTH_SKEW), keeps their logs in $(BUILD)/budget/BUDGET_TAG and prints each run's residual
# offset, gain and sampling error per channel and the spur each predicts. The runs' own spur checks
# fail where the target is missed, so this target fails only on a log without budget lines or on a
# scoreboard mismatch. BUDGET_RUNS entries are BUILD:TEST:SEED.
BUDGET_RUNS ?= small:cal_spurs_single:10 small:cal_spurs_dual:20 large:cal_spurs_single:2 \
	large:cal_spurs_single:6 large:cal_spurs_dual:2 large:cal_spurs_dual:10 large:cal_spurs_dual:12 \
	large:cal_spurs_dual:20
BUDGET_ARGS ?=
BUDGET_TAG ?= blind
BUDGET_LOGS = $(foreach run,$(BUDGET_RUNS),$(BUILD)/budget/$(BUDGET_TAG)/$(subst :,_,$(run)).log)

.PHONY: budget

budget: $(addprefix tb-,$(sort $(foreach run,$(BUDGET_RUNS),$(word 1,$(subst :, ,$(run))))))
	@mkdir -p $(BUILD)/budget/$(BUDGET_TAG)
	@for run in $(BUDGET_RUNS); do echo "$${run//:/ } $(strip +BUDGET $(BUDGET_ARGS))"; done \
	  | BUILD=$(BUILD) TEST_TIMEOUT=0 xargs -P 2 -L 1 scripts/run_tests.sh --one || true
	@status=0; for run in $(BUDGET_RUNS); do \
	  log=$(BUILD)/test/$$(scripts/run_tests.sh --name $${run//:/ } $(strip +BUDGET $(BUDGET_ARGS))).log; \
	  cp $$log $(BUILD)/budget/$(BUDGET_TAG)/$${run//:/_}.log || status=1; \
	  grep -q "^\[SB\].* 0 mismatches,.*model errors 0," $$log || { echo "scoreboard failed, see $$log"; status=1; }; \
	done; \
	python3 dv/python/tic_budget.py $(BUDGET_LOGS) || status=1; exit $$status

# COVERAGE
# Line and branch points of the RTL and the testbench's cover points, from a subset of the test list.
# The simulator sits where scripts/run_tests.sh looks for it, under $(BUILD)/coverage.
COVERAGE_WAIVERS := dv/coverage_waivers.vlt
COVERAGE_MIN ?= 90

.PHONY: coverage $(addprefix coverage-tb-,$(BUILDS))

coverage:
	@$(MAKE) --no-print-directory $(PARALLEL) $(addprefix coverage-tb-,$(BUILDS))
	BUILD=$(BUILD)/coverage JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  $(PYTHON) scripts/coverage.py --tests $(TESTS) --minimum $(COVERAGE_MIN)

# The coverage runs are short, so their builds trade speed of simulation for speed of compilation.
$(addprefix coverage-tb-,$(BUILDS)): SIM_OPT = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0
$(addprefix coverage-tb-,$(BUILDS)): coverage-tb-%:
	@mkdir -p $(BUILD)/coverage/tb/$*
	$(VERILATOR_GEN) --coverage-line --coverage-user --top-module $(TB_TOP) --Mdir $(BUILD)/coverage/tb/$* \
	  $(LINT_WAIVERS) $(TB_WAIVERS) $(COVERAGE_WAIVERS) -f $(RTL_F_$*) +incdir+$(TB_DIR) $(TB_SRCS) \
	  > $(BUILD)/coverage/tb/$*/build.log 2>&1 \
	  || { cat $(BUILD)/coverage/tb/$*/build.log; echo "coverage testbench build $* failed"; exit 1; }
	$(call TB_COMPILE,$(BUILD)/coverage/tb/$*,coverage testbench build $*)

# GENERATED COEFFICIENT TABLE
fir:
	$(PYTHON) scripts/gen_fir.py

# MUTANTS
mutants:
	BUILD=$(BUILD) $(PYTHON) scripts/mutants.py run --cores $(JOBS)

# FORMAL
# Each proof runs in its own folder, and every proof runs even after another fails. sby exits
# non-zero on a failed, undecided or broken proof. tic_ring_core (k-induction), tic_land and
# tic_land_pair (abc pdr) are unbounded, and tic_ring is bounded at depth 24. tic_land_pair is too
# slow for CI, so it runs only when named (FORMAL_PROOFS=tic_land_pair). The proof tops then
# run under random traffic in Verilator, so that every proof property also runs as a concurrent
# assertion, also with calibration resets taken over pending applies (+reset_over_apply).
FORMAL_DIR := dv/formal
FORMAL_PROOFS ?= tic_ring_core tic_ring tic_land
FORMAL_SIM_SRCS := $(addprefix rtl/,tic_pkg.sv tic_esq.sv tic_copy_reg.sv tic_ctx_ring.sv tic_ctx.sv \
	tic_trim_auto.sv tic_trim_prep.sv tic_trim_learn.sv tic_trim.sv) \
	$(addprefix $(FORMAL_DIR)/,tic_formal_env.sv tic_formal_reset.sv tic_ring_rule_check.sv tic_ring_proof.sv \
	tic_land_check.sv tic_land_proof.sv tic_formal_sim.sv)
FORMAL_SIM_SEEDS ?= 1 2 3
FORMAL_SIM_OVERLAP_SEEDS ?= 1 2

formal:
	@mkdir -p $(BUILD)/formal; failed=""; \
	for proof in $(FORMAL_PROOFS); do \
	  dir=$(BUILD)/formal/$$proof; start=$$(date +%s); \
	  if TMPDIR=/tmp sby -f $(FORMAL_DIR)/$$proof.sby -d $$dir > $$dir.log 2>&1; then result=passed; \
	  else result=FAILED; failed="$$failed $$proof"; fi; \
	  grep -E "summary: (engine|successful|failed|counterexample)|DONE" $$dir.log || tail -n 20 $$dir.log; \
	  echo "=== formal $$proof $$result in $$(( $$(date +%s) - start )) s"; \
	done; \
	sim=$(BUILD)/formal/sim; mkdir -p $$sim; \
	if $(VERILATOR_SIM) --top-module tic_formal_sim --Mdir $$sim +define+TIC_SMALL $(LINT_WAIVERS) \
	  $(FORMAL_DIR)/formal_waivers.vlt $(FORMAL_SIM_SRCS) > $$sim/build.log 2>&1; then \
	  for seed in $(FORMAL_SIM_SEEDS); do \
	    log=$$sim/seed_$$seed.log; \
	    if $$sim/Vtic_formal_sim +verilator+seed+$$seed > $$log 2>&1 && \
	      ! grep -qE "%Error|Assertion failed" $$log && grep -q "TEST PASSED" $$log; then \
	      echo "PASS formal_sim $$seed: $$(grep commits $$log)"; \
	    else echo "FAIL formal_sim $$seed, see $$log"; failed="$$failed formal_sim_$$seed"; fi; \
	  done; \
	  for seed in $(FORMAL_SIM_OVERLAP_SEEDS); do \
	    log=$$sim/reset_over_apply_$$seed.log; \
	    if $$sim/Vtic_formal_sim +verilator+seed+$$seed +reset_over_apply > $$log 2>&1 && \
	      ! grep -qE "%Error|Assertion failed" $$log && grep -q "TEST PASSED" $$log; then \
	      echo "PASS formal_sim $$seed, calibration resets over pending applies: $$(grep commits $$log)"; \
	    else echo "FAIL formal_sim $$seed +reset_over_apply, see $$log"; failed="$$failed formal_sim_overlap_$$seed"; fi; \
	  done; \
	else cat $$sim/build.log; failed="$$failed formal_sim_build"; fi; \
	if [ -n "$$failed" ]; then echo "formal failed:$$failed"; exit 1; fi

# FORMAT
format:
	verible-verilog-format --inplace $(FORMAT_SRCS)

format-check:
	@status=0; \
	for file in $(FORMAT_SRCS); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; \
	exit $$status

# SYNTHESIS
# The stock flow synthesizes each build and OpenSTA times its netlist at the slow corner. Setting
# TOP to a unit module synthesizes that unit alone. Synthesis is hierarchical by default, so every
# module above the platform's SYNTH_MINIMUM_KEEP_SIZE is mapped once however many lanes use it, and
# the report lists the area of each unit. The flat large build did not finish within 75 minutes.
# SYNTH_HIERARCHICAL=0 gives the flat netlist in a folder of its own.
SYNTH_HIERARCHICAL ?= 1
SYNTH_DIR = $(BUILD)/synth/$*/$(TOP)$(if $(filter 1,$(SYNTH_HIERARCHICAL)),,-flat)
SYNTH_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp $(MAKE) --no-print-directory \
	-C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(JOBS) \
	WORK_HOME=$(abspath $(SYNTH_DIR)) SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) TIC_ROOT=$(CURDIR) \
	TIC_FILELIST=$(CURDIR)/$(RTL_F_$*) TIC_TOP=$(TOP) TIC_NAME=$(TOP)_$*

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the flow scripts"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/sources.digest
	$(PYTHON) scripts/unit_sources.py --digest $(RTL_F_$*) $(TOP) > $(SYNTH_DIR)/sources.digest.new
	$(SYNTH_FLOW) synth
	@dir=$(SYNTH_DIR); flow=$$dir/%/asap7/$(TOP)_$*/base; \
	$(PYTHON) scripts/synth_area.py --top $(TOP) $${flow/\%/reports}/synth_stat.txt > $$dir/report.txt; \
	TIC_ROOT=$(CURDIR) TIC_TOP=$(TOP) TIC_NETLIST=$${flow/\%/results}/1_2_yosys.v \
	  TIC_LIBS="$$($(SYNTH_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  TIC_STA_REPORT=$$dir/sta.txt sta -no_init -no_splash -exit syn/sta.tcl > $$dir/sta.log 2>&1 \
	  || { cat $$dir/sta.log; echo "timing of $* failed"; exit 1; }; \
	if grep -E "^(Error|\[ERROR)|^Warning[ 0-9]*:.*(unknown|not found)" $$dir/sta.log; then \
	  echo "timing of $* failed, see $$dir/sta.log"; exit 1; fi; \
	cat $$dir/sta.txt >> $$dir/report.txt; \
	for section in Area "Setup summary" "Unconstrained endpoints" "Worst paths" "Failing endpoints by unit" \
	  "Worst endpoints"; do \
	  grep -q "^== $$section" $$dir/report.txt || { echo "report of $* lacks $$section"; exit 1; }; \
	done; \
	grep -q "^worst slack max" $$dir/report.txt || { echo "report of $* lacks the worst slack"; exit 1; }; \
	mv $$dir/sources.digest.new $$dir/sources.digest; \
	echo "=== synth $* $(TOP): $$dir/report.txt"; cat $$dir/report.txt

# ASSEMBLED TOPS
# A whole build does not finish hierarchical synthesis in hours, so each unit of tic_top is
# synthesized alone (make synth-<build> TOP=<unit>) and the top is assembled from their netlists. The
# top itself is synthesized with every unit as a black box, and OpenSTA times it with the unit
# netlists read beside it, so every path between units is timed against the top's own ports. A unit
# is synthesized again unless its netlist was made from the same logic: the digest of every file that
# the unit reads, with comments and whitespace removed (scripts/unit_sources.py), is kept beside it.
# OpenSTA reads no parameter values on an instance, so the local parameters that yosys lists on the
# black-box instances are removed. The units take no parameters, so nothing is lost.
ASSEMBLED_UNITS := tic_rst_sync tic_ingest tic_offgain tic_fdcorr tic_out tic_msd tic_qual tic_calseq \
	tic_ctx tic_trim tic_csr
ASSEMBLED_DIR = $(BUILD)/synth/$*/assembled
unit_results = $(BUILD)/synth/$(1)/$(2)/results/asap7/$(2)_$(1)/base

.PHONY: $(addprefix synth-assembled-,$(BUILDS))

$(addprefix synth-assembled-,$(BUILDS)): synth-assembled-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the flow scripts"; exit 1; }
	@for unit in $(ASSEMBLED_UNITS); do \
	  netlist=$(call unit_results,$*,$${unit})/1_2_yosys.v; \
	  digest=$$($(PYTHON) scripts/unit_sources.py --digest $(RTL_F_$*) $${unit}) || exit 1; \
	  if [ ! -f $$netlist ] || [ "$$(cat $(BUILD)/synth/$*/$${unit}/sources.digest 2>/dev/null)" != "$$digest" ]; then \
	    $(MAKE) --no-print-directory synth-$* TOP=$$unit > /dev/null \
	      || { echo "synthesis of $$unit failed, see $(BUILD)/synth/$*/$$unit"; exit 1; }; \
	  fi; \
	done
	@mkdir -p $(ASSEMBLED_DIR)
	$(SYNTH_FLOW) SYNTH_HIERARCHICAL=0 WORK_HOME=$(abspath $(ASSEMBLED_DIR)/top) TIC_TOP=$(TOP) \
	  TIC_NAME=$(TOP)_$* SYNTH_BLACKBOXES="$(ASSEMBLED_UNITS)" \
	  $(abspath $(ASSEMBLED_DIR))/top/results/asap7/$(TOP)_$*/base/1_2_yosys.v > $(ASSEMBLED_DIR)/top.log 2>&1 \
	  || { tail -n 20 $(ASSEMBLED_DIR)/top.log; echo "synthesis of the $* top failed"; exit 1; }
	@dir=$(ASSEMBLED_DIR); \
	perl -0pe 's/^(  \S+) #\(\n.*?^  \) (\S+ \()$$/$$1 $$2/gms' \
	  $$dir/top/results/asap7/$(TOP)_$*/base/1_2_yosys.v > $$dir/top.v; \
	netlists="$$dir/top.v $(foreach unit,$(ASSEMBLED_UNITS),$(call unit_results,$*,$(unit))/1_2_yosys.v)"; \
	twice=$$(sed -n 's/^module \(\S*\).*/\1/p' $$netlists | sort | uniq -d); \
	[ -z "$$twice" ] || { echo "modules defined in two netlists: $$twice"; exit 1; }; \
	TIC_ROOT=$(CURDIR) TIC_TOP=$(TOP) TIC_STA_REPORT=$$dir/sta.txt \
	  TIC_NETLIST="$$netlists" \
	  TIC_LIBS="$$($(SYNTH_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -no_splash -exit syn/sta.tcl > $$dir/sta.log 2>&1 \
	  || { cat $$dir/sta.log; echo "timing of the assembled $* top failed"; exit 1; }; \
	if grep -E "^(Error|\[ERROR)|^Warning[ 0-9]*:.*(unknown|not found|redefin)" $$dir/sta.log; then \
	  echo "timing of the assembled $* top failed, see $$dir/sta.log"; exit 1; fi; \
	$(PYTHON) scripts/synth_report.py --timing $$dir/sta.txt \
	  $(foreach unit,$(ASSEMBLED_UNITS),--unit $(unit)=$(BUILD)/synth/$*/$(unit)/report.txt) | tee $$dir/report.txt

# LAYOUT
# The stock flow takes one module of a build (TOP) from the synthesis settings through floorplan,
# placement, clock tree and routing at the WC and BC corners, and pnr_report.py reads its reports.
# A whole build is far past the memory of one machine, so make pnr lays out the modules of PNR_UNITS
# one after another: every unit below 40,000 cells whole, and the larger units module by module,
# with a module that is repeated per lane laid out once.
# A unit with PNR_BLACKBOXES_<unit> is laid out without those modules. They are synthesized as black
# boxes, and syn/pnr_glue.tcl turns their pins into ports of the unit, which are timed like every
# other port.
# The die follows the utilization and the pin count (syn/pnr_floorplan.tcl) unless
# TIC_DIE_SIZE_<unit> fixes it in um, as for the RAM macros of tic_out.
PNR_BUILD ?= small
PNR_UNITS ?= tic_out tic_ingest tic_ctx tic_csr tic_trim tic_qual \
	tic_fd_fir tic_fd_lane tic_fdcorr \
	tic_offgain_lane tic_og_est tic_og_loop tic_og_win tic_offgain \
	tic_msd_lane tic_msd_est tic_msd_sums tic_msd \
	tic_solve tic_track_error tic_track_ring tic_track tic_calseq
PNR_BLACKBOXES_tic_fdcorr = tic_fd_fir tic_fd_lane
PNR_BLACKBOXES_tic_offgain = tic_offgain_lane tic_og_est tic_og_loop tic_og_win
PNR_BLACKBOXES_tic_msd_est = tic_msd_lane
PNR_BLACKBOXES_tic_msd = tic_msd_est tic_msd_sums
PNR_BLACKBOXES_tic_track = tic_track_error tic_track_ring
PNR_BLACKBOXES_tic_calseq = tic_solve tic_track
TIC_DIE_SIZE_tic_out ?= 140

# Units with thousands of pins place them on M4 to M7 at 0.1 um of edge each, which halves the die
# that 0.2 um on M4 and M5 would need. Each layer still holds one pin per 0.2 um, and the die is
# what sets the memory of detailed routing (out of memory at 12.1 GB on a 180 um die).
PNR_WIDE_PINS = tic_csr tic_offgain
PNR_PIN_ARGS = $(if $(filter $(TOP),$(PNR_WIDE_PINS)),IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" \
	TIC_PIN_PITCH=0.1)
PNR_DIR = $(BUILD)/pnr/$*/$(TOP)
PNR_BLACKBOXES = $(PNR_BLACKBOXES_$(TOP))
PNR_GLUE = $(PNR_DIR)/glue
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp $(MAKE) --no-print-directory \
	-C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk NUM_CORES=$(JOBS) \
	WORK_HOME=$(abspath $(PNR_DIR)) TIC_ROOT=$(CURDIR) TIC_FILELIST=$(CURDIR)/$(RTL_F_$*) \
	TIC_TOP=$(TOP) TIC_NAME=$(TOP)_$* TIC_DIE_SIZE=$(or $(TIC_DIE_SIZE),$(TIC_DIE_SIZE_$(TOP))) \
	$(PNR_PIN_ARGS)

pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$(PNR_BUILD) TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# The black boxes keep no parameters, so that the netlist reads them as plain modules, and their
# instance names lose the generate brackets that would end up in port names.
$(addprefix pnr-,$(BUILDS)): pnr-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the flow scripts"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@echo "=== pnr $* $(TOP): $(PNR_DIR)/flow.log"
ifneq ($(PNR_BLACKBOXES),)
	@mkdir -p $(PNR_GLUE)
	@$(PNR_FLOW) WORK_HOME=$(abspath $(PNR_GLUE)) SYNTH_BLACKBOXES="$(PNR_BLACKBOXES)" \
	  $(abspath $(PNR_GLUE))/results/asap7/$(TOP)_$*/base/1_2_yosys.v > $(PNR_GLUE)/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_GLUE)/synth.log; echo "synthesis of the $(TOP) glue failed"; exit 1; }
	@perl -0pe 's/^(  \S+) #\(\n.*?^  \) (\S+ +\()$$/$$1 $$2/gms' \
	  $(PNR_GLUE)/results/asap7/$(TOP)_$*/base/1_2_yosys.v \
	  | perl -pe 's/^(  (?:$(subst $(space),|,$(strip $(PNR_BLACKBOXES)))) )\\(\S+)/my $$p = $$1; $$p . ($$2 =~ s#\W#_#gr)/e' \
	  > $(PNR_GLUE)/blackboxes.v
	@TIC_TOP=$(TOP) TIC_BLACKBOXES="$(PNR_BLACKBOXES)" TIC_GLUE_NETLIST=$(PNR_GLUE)/blackboxes.v \
	  TIC_GLUE_OUT=$(abspath $(PNR_GLUE)).v \
	  TIC_VERILOG_FILES="$$($(PNR_FLOW) print-VERILOG_FILES | sed -n 's/^VERILOG_FILES: //p')" \
	  TIC_DEFINES="$$($(PNR_FLOW) print-VERILOG_DEFINES | sed -n 's/^VERILOG_DEFINES: //p')" \
	  TIC_LIBS="$$($(PNR_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  yosys -q -l $(PNR_GLUE)/glue.log -c syn/pnr_glue.tcl > /dev/null \
	  || { tail -n 20 $(PNR_GLUE)/glue.log; echo "the $(TOP) glue netlist failed"; exit 1; }
endif
	@$(PNR_FLOW) $(if $(PNR_BLACKBOXES),SYNTH_NETLIST_FILES=$(abspath $(PNR_GLUE)).v) finish \
	  > $(PNR_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/flow.log; echo "pnr $* $(TOP) failed"; exit 1; }
	$(PYTHON) scripts/pnr_report.py $(PNR_DIR) $(TOP)_$* | tee $(PNR_DIR)/report.txt

# The report script must accept the complete fixture, and exit with status 2 once any one of its
# sections is removed.
PNR_FIXTURE := dv/tests/cases/pnr_report
PNR_SECTIONS := "^WC setup" "^WC hold" "^BC setup" "^BC hold" "^power WC" "^power BC" "^Total" \
	drc_errors instance__area instance__utilization

pnr-report-check:
	@mkdir -p $(BUILD); dir=$(BUILD)/pnr_report_check; \
	$(PYTHON) scripts/pnr_report.py $(PNR_FIXTURE) fixture > /dev/null \
	  || { echo "the complete fixture was rejected"; exit 1; }; \
	for section in $(PNR_SECTIONS); do \
	  rm -rf $$dir; cp -r $(PNR_FIXTURE) $$dir; \
	  grep -rl -e "$$section" $$dir | xargs -r sed -i "/$$section/d"; \
	  status=0; $(PYTHON) scripts/pnr_report.py $$dir fixture > /dev/null || status=$$?; \
	  [ $$status = 2 ] || { echo "the fixture without $$section gave status $$status, not 2"; exit 1; }; \
	done; \
	rm -rf $$dir; echo "pnr report check passed"

# GATE LEVEL
# Netlists of the small build run in Icarus from unknown register values, with the platform's cell
# models and the testbench's RAM models. GLS_SYNTH is the small build's synthesis folder, as make
# synth-assembled-small leaves it, and a missing netlist fails the target. The tic_out netlist runs
# its own testbench, and GLS_NETLIST can name the routed netlist of make pnr instead. The assembled
# top (top.v with every unit netlist) replays GLS_TEST: the Verilator testbench runs it with
# +GLS_DUMP, which writes the pins and the model's expected outputs of every edge, and
# tic_top_gls.sv drives the netlist with those inputs and compares its outputs. Icarus takes about
# 100 s and 7.6 GB to build the small top and 8 minutes and 3 GB to run gls_top on it.
GLS_SYNTH ?= $(BUILD)/synth/small
GLS_NETLIST ?= $(GLS_SYNTH)/tic_out/results/asap7/tic_out_small/base/1_2_yosys.v
GLS_TOP_NETLISTS = $(GLS_SYNTH)/assembled/top.v \
	$(foreach unit,$(ASSEMBLED_UNITS),$(GLS_SYNTH)/$(unit)/results/asap7/$(unit)_small/base/1_2_yosys.v)
GLS_TEST ?= gls_top 1
GLS_DIR = $(BUILD)/gls
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_TIME = /usr/bin/time -f "=== $(1): %e s, %M kB peak" -a -o $(GLS_DIR)/time.log

.PHONY: gls gls-out gls-top gls-netlists

gls: gls-out gls-top

gls-netlists:
	@for netlist in $(GLS_TOP_NETLISTS); do \
	  test -f $$netlist || { echo "missing netlist $$netlist"; exit 1; }; \
	done

gls-out:
	@test -f $(GLS_NETLIST) || { echo "missing netlist $(GLS_NETLIST)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	iverilog -g2012 -DTIC_SMALL -o $(GLS_DIR)/tic_out.vvp rtl/tic_pkg.sv dv/gls/tic_out_gls.sv \
	  $(GLS_NETLIST) $(CELL_MODELS) $(FAKERAM_MODELS) > $(GLS_DIR)/tic_out_build.log 2>&1 \
	  || { cat $(GLS_DIR)/tic_out_build.log; echo "gate-level build of tic_out failed"; exit 1; }
	vvp -n $(GLS_DIR)/tic_out.vvp | tee $(GLS_DIR)/tic_out.log
	@grep -q "^TEST PASSED" $(GLS_DIR)/tic_out.log

# The expected outputs come from the reference model, so the Verilator run must pass first.
gls-top: gls-netlists tb-small
	@mkdir -p $(GLS_DIR)/top
	@rm -f $(GLS_DIR)/top/*.txt $(GLS_DIR)/time.log
	BUILD=$(BUILD) TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_tests.sh --one small $(GLS_TEST) \
	  +GLS_DUMP=$(GLS_DIR)/top
	$(call GLS_TIME,iverilog tic_top) iverilog -g2012 -DTIC_SMALL -o $(GLS_DIR)/tic_top.vvp \
	  rtl/tic_pkg.sv dv/gls/tic_top_gls.sv $(GLS_TOP_NETLISTS) $(CELL_MODELS) $(FAKERAM_MODELS) \
	  > $(GLS_DIR)/tic_top_build.log 2>&1 \
	  || { cat $(GLS_DIR)/tic_top_build.log; echo "gate-level build of the top failed"; exit 1; }
	$(call GLS_TIME,vvp tic_top) vvp -n $(GLS_DIR)/tic_top.vvp +GLS_DIR=$(GLS_DIR)/top \
	  | tee $(GLS_DIR)/tic_top.log
	@tail -n 2 $(GLS_DIR)/time.log
	@grep -q "^TEST PASSED" $(GLS_DIR)/tic_top.log

clean:
	rm -rf $(BUILD)
