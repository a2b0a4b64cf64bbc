# the meter's sketch unit at the full and formal sizes
UNIT_CFLAGS ?= -O2
VOL_CMS_VLT := verilator --binary --timing --assert -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
               -O3 -CFLAGS $(UNIT_CFLAGS) --timescale 1ns/1ps -j 2
VOL_CMS_RUNS := vol_cms_full vol_cms_formal
VOL_CMS_DIR := $(or $(BUILD),build)/unit
VOL_CMS_SRC := $(shell cat rtl/shm_models.f) rtl/shm_rf_1r1w.sv rtl/shm_ram_1rw.sv rtl/shm_ram_1r1w.sv \
               rtl/shm_vol_pkg.sv rtl/shm_vol_cms.sv dv/unit/vol_cms/tb_vol_cms_pkg.sv dv/unit/vol_cms/tb_vol_cms.sv

.PHONY: vol-unit-cms $(addprefix vol-unit-,$(VOL_CMS_RUNS))

vol-unit-cms: $(addprefix vol-unit-,$(VOL_CMS_RUNS))

# each run records PASS or FAIL in its result.txt and fails on FAIL
$(addprefix vol-unit-,$(VOL_CMS_RUNS)): vol-unit-%:
	@mkdir -p $(VOL_CMS_DIR)/$*
	@rm -f $(VOL_CMS_DIR)/$*/result.txt
	@if $(VOL_CMS_VLT) --top-module tb_vol_cms --Mdir $(VOL_CMS_DIR)/$* -o tb \
	     $(if $(filter %_formal,$*),+define+SHM_VOL_SIZE_FORMAL) $(VOL_CMS_SRC) > $(VOL_CMS_DIR)/$*/build.log 2>&1; then \
	   if $(VOL_CMS_DIR)/$*/tb +verilator+rand+reset+2 +verilator+seed+1 > $(VOL_CMS_DIR)/$*/run.log 2>&1; then \
	     echo "PASS unit_$*" > $(VOL_CMS_DIR)/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(VOL_CMS_DIR)/$*/run.log)" > $(VOL_CMS_DIR)/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(VOL_CMS_DIR)/$*/result.txt; fi
	@cat $(VOL_CMS_DIR)/$*/result.txt
	@grep -q '^PASS' $(VOL_CMS_DIR)/$*/result.txt
