VOL_BUILD := $(or $(BUILD),build)

# the testbench is the scan detector's, built on the meter's file list
ifndef tb_verilate
include dv/tb/tb.mk
endif
VOL_VERILATE := $(call tb_verilate,-f rtl/shm_models.f -f rtl/shm_vol.f -f dv/vol/tb/tb.f)
VOL_TB_SOURCES := $(call tb_sources,dv/vol/tb/tb.f) rtl/shm_vol.f
VOL_JOBS ?= $(shell nproc)

include dv/unit/vol_unit.mk

.PHONY: vol-tb vol-test vol-accuracy vol-mutants

vol-tb: $(VOL_BUILD)/vol_tb/Vtb_top $(VOL_BUILD)/vol_tb_formal/Vtb_top

$(VOL_BUILD)/vol_tb/Vtb_top: $(VOL_TB_SOURCES)
	@mkdir -p $(dir $@)
	$(VOL_VERILATE) -Mdir $(VOL_BUILD)/vol_tb -o Vtb_top

$(VOL_BUILD)/vol_tb_formal/Vtb_top: $(VOL_TB_SOURCES)
	@mkdir -p $(dir $@)
	$(VOL_VERILATE) +define+SHM_VOL_SIZE_FORMAL -Mdir $(VOL_BUILD)/vol_tb_formal -o Vtb_top

# the unit targets fail on their own mismatches, so reaching the scenarios means they passed
vol-test: vol-unit-cms vol-unit-pol vol-tb
	python3 dv/vol/run_tests.py --sim $(abspath $(VOL_BUILD))/vol_tb/Vtb_top \
	  --sim-formal $(abspath $(VOL_BUILD))/vol_tb_formal/Vtb_top \
	  --out $(abspath $(VOL_BUILD))/vol_tests --jobs $(VOL_JOBS) \
	  --unit-results $(foreach run,$(VOL_CMS_RUNS) $(VOL_POL_RUNS),$(VOL_BUILD)/unit/$(run)/result.txt)

# detection and policing accuracy of the model, every seed, outside CI
vol-accuracy:
	python3 dv/vol/model/vol_accuracy.py

# one-line faults from the meter's mutant table, each on a copy of the committed tree
vol-mutants:
	python3 dv/mutants/run.py --block meter $(VOL_MUTANT_ARGS)
include dv/vol/cov.mk
