SHELL := /bin/bash
export TMPDIR := /tmp

BUILD    ?= build
RTL      := $(shell cat rtl/shm.f)
MODELS   := $(shell cat rtl/shm_models.f)
PROFILES := FULL LAYOUT FORMAL
VLT_LINT := verilator --lint-only -Wall --top-module shm_top

.PHONY: all lint test elab accuracy mutants ci clean

all: lint test elab

lint:
	@set -e; for p in $(PROFILES); do \
	  echo "lint verilator $$p"; \
	  case $$p in FULL) d="";; LAYOUT) d="+define+SHM_SIZE_LAYOUT";; FORMAL) d="+define+SHM_SIZE_FORMAL";; esac; \
	  $(VLT_LINT) $$d $(MODELS) $(RTL); \
	  echo "lint slang $$p"; \
	  case $$p in FULL) d="";; LAYOUT) d="-D SHM_SIZE_LAYOUT";; FORMAL) d="-D SHM_SIZE_FORMAL";; esac; \
	  slang --top shm_top $$d $(MODELS) $(RTL) > $(TMPDIR)/shm_slang_$$p.log 2>&1 || { cat $(TMPDIR)/shm_slang_$$p.log; exit 1; }; \
	  grep -q "0 errors, 0 warnings" $(TMPDIR)/shm_slang_$$p.log || { cat $(TMPDIR)/shm_slang_$$p.log; exit 1; }; \
	done

elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys

include dv/tb/tb.mk
include dv/unit/unit.mk
include dv/cov/cov.mk
include syn/synth.mk
include syn/gls.mk
include syn/pnr.mk
include formal/formal.mk

test: unit-results tb
	python3 dv/run_tests.py --sim $(abspath $(BUILD))/tb/Vtb_top --sim-formal $(abspath $(BUILD))/tb_formal/Vtb_top \
	  --out $(abspath $(BUILD))/tests --unit-results $(BUILD)/unit/results.txt

clean:
	rm -rf $(BUILD)

# accuracy figures of the admission rule on the accuracy trace, every seed
accuracy:
	python3 dv/model/accuracy.py --stress

# one-line faults from the mutant table, each on a copy of the committed tree
mutants:
	python3 dv/mutants/run.py

# everything CI runs, in this order
ci:
	$(MAKE) lint elab
	$(MAKE) -j4 test
	$(MAKE) coverage
	$(MAKE) -j3 formal
	$(MAKE) mutants
