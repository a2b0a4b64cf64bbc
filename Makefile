SHELL := /bin/bash
export TMPDIR := /tmp

BUILD    ?= build
RTL      := $(shell cat rtl/shm.f)
MODELS   := $(shell cat rtl/shm_models.f)
PROFILES := FULL LAYOUT FORMAL
VLT_LINT := verilator --lint-only -Wall --top-module shm_top
NPROC    := $(shell nproc)

# processor seconds of every process that a recipe's shell has waited for, from a file written by the
# shell's times. times must run in the recipe's own shell, because a subshell starts from zero.
times_seconds = awk 'NR == 2 {gsub(/[ms]/, " "); print int($$1 * 60 + $$2 + $$3 * 60 + $$4)}' $(1)

# a target that runs its own parts side by side takes every core, unless make was given -j
PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(NPROC))

# stages of make ci, which all run side by side under one make -j$(NPROC). another block appends
# its own targets to these lists.
CI_LINT     := lint
CI_ELAB     := elab
CI_COVERAGE := coverage
CI_FORMAL   := formal
CI_MUTANTS  := mutants

# coverage runs every scenario and unit testbench of test with assertions on, so the test stage
# holds only what coverage does not run
CI_TEST     :=

CI_LINT     += vol-lint
CI_ELAB     += vol-elab
CI_COVERAGE += vol-coverage
CI_FORMAL   += vol-formal
CI_MUTANTS  += vol-mutants

CI_FORMAL   += syn-formal

.PHONY: all lint test elab accuracy mutants ci ci-stages clean

all: lint test elab

# one run per profile and tool, so that make -j runs them side by side
LINT_DIR  := $(BUILD)/lint
LINT_RUNS := $(foreach p,$(PROFILES),lint-verilator-$(p) lint-slang-$(p))
size_define = $(if $(filter LAYOUT,$(1)),SHM_SIZE_LAYOUT,$(if $(filter FORMAL,$(1)),SHM_SIZE_FORMAL))

.PHONY: $(LINT_RUNS)

lint: $(LINT_RUNS)

$(addprefix lint-verilator-,$(PROFILES)): lint-verilator-%:
	@echo "lint verilator $*"
	@$(VLT_LINT) $(addprefix +define+,$(call size_define,$*)) $(MODELS) $(RTL)

$(addprefix lint-slang-,$(PROFILES)): lint-slang-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint slang $*"
	@slang --top shm_top $(addprefix -D ,$(call size_define,$*)) $(MODELS) $(RTL) > $(LINT_DIR)/slang_$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang_$*.log; exit 1; }
	@grep -q "0 errors, 0 warnings" $(LINT_DIR)/slang_$*.log || { cat $(LINT_DIR)/slang_$*.log; exit 1; }

elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys

# the meter, on its own file list
VOL_RTL       := $(shell cat rtl/shm_vol.f)
VOL_VLT_LINT  := verilator --lint-only -Wall --top-module shm_vol_top
VOL_LINT_RUNS := $(foreach p,$(PROFILES),vol-lint-verilator-$(p) vol-lint-slang-$(p))
vol_size_define = $(if $(filter LAYOUT,$(1)),SHM_VOL_SIZE_LAYOUT,$(if $(filter FORMAL,$(1)),SHM_VOL_SIZE_FORMAL))

.PHONY: vol-lint vol-elab $(VOL_LINT_RUNS)

vol-lint: $(VOL_LINT_RUNS)

$(addprefix vol-lint-verilator-,$(PROFILES)): vol-lint-verilator-%:
	@echo "vol-lint verilator $*"
	@$(VOL_VLT_LINT) $(addprefix +define+,$(call vol_size_define,$*)) $(MODELS) $(VOL_RTL)

$(addprefix vol-lint-slang-,$(PROFILES)): vol-lint-slang-%:
	@mkdir -p $(LINT_DIR)
	@echo "vol-lint slang $*"
	@slang --top shm_vol_top $(addprefix -D ,$(call vol_size_define,$*)) $(MODELS) $(VOL_RTL) \
	  > $(LINT_DIR)/vol_slang_$*.log 2>&1 || { cat $(LINT_DIR)/vol_slang_$*.log; exit 1; }
	@grep -q "0 errors, 0 warnings" $(LINT_DIR)/vol_slang_$*.log || { cat $(LINT_DIR)/vol_slang_$*.log; exit 1; }

vol-elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/vol_elab.log -s syn/elab_vol.ys

include dv/tb/tb.mk
include dv/unit/unit.mk
include dv/cov/cov.mk
include syn/synth.mk
include syn/syn_unit.mk
include syn/syn_synth.mk
include syn/gls.mk
include syn/pnr.mk
include formal/formal.mk
include formal/vol/vol_formal.mk
include formal/syn/syn_formal.mk
include dv/vol/vol.mk
include syn/syn_lint.mk
include dv/syn/syn.mk
include dv/syn/targets.mk

test: unit-results tb
	python3 dv/run_tests.py --sim $(abspath $(BUILD))/tb/Vtb_top --sim-formal $(abspath $(BUILD))/tb_formal/Vtb_top \
	  --out $(abspath $(BUILD))/tests --unit-results $(BUILD)/unit/results.txt

clean:
	rm -rf $(BUILD)

# accuracy figures of the sketch on the accuracy trace and its variants, every seed
accuracy:
	python3 dv/model/accuracy.py --stress --late

# one-line faults from the mutant table, each on a copy of the committed tree
mutants:
	python3 dv/mutants/run.py $(MUTANT_ARGS)

# -k keeps the other stages going after a failure, and the summary fails when any stage failed
CI_STAGES = $(CI_LINT) $(CI_ELAB) $(CI_TEST) $(CI_COVERAGE) $(CI_FORMAL) $(CI_MUTANTS)
CI_DIR    := $(BUILD)/ci

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(NPROC) ci-stages; \
	python3 dv/ci_summary.py --dir $(CI_DIR) --seconds $$(( $$(date +%s) - start )) --cores $(NPROC) $(CI_STAGES)

ci-stages: $(addprefix ci-stage-,$(CI_STAGES))

# the mutant stages take the scenarios that the coverage stages generated
ci-stages: export MUTANT_ARGS += --stimulus $(COV_DIR)/tests
ci-stages: export VOL_MUTANT_ARGS += --stimulus $(VOL_COV_DIR)/tests

# a stage keeps its output in its own log, and its status, wall time and processor time in a file
# of its own. a failed stage still exits 0, so that the stages ordered after it run, and the summary
# fails.
ci-stage-%:
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; then status=PASS; else status=FAIL; fi; \
	times > $(CI_DIR)/$*.times; \
	cpu=$$($(call times_seconds,$(CI_DIR)/$*.times)); \
	echo "$$status $* $$(( $$(date +%s) - start )) $$cpu" > $(CI_DIR)/$*.status; \
	echo "$$status $* in $$(( $$(date +%s) - start )) s, processor time $$cpu s"; \
	[ $$status = PASS ] || tail -n 40 $(CI_DIR)/$*.log

# mutant stages start after the coverage stages, which have by then generated the scenarios and
# filled the compiler cache with every unit testbench build that the mutant rows repeat
$(addprefix ci-stage-,$(CI_MUTANTS)): | $(addprefix ci-stage-,$(CI_COVERAGE))
