# the meter's sketch unit at the full and formal sizes
VOL_CMS_VLT := verilator --binary --timing --assert -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
               -O3 -CFLAGS -O2 --timescale 1ns/1ps -j 2
VOL_CMS_RUNS := vol_cms_full vol_cms_formal
VOL_CMS_SRC := $(shell cat rtl/shm_models.f) rtl/shm_rf_1r1w.sv rtl/shm_ram_1rw.sv rtl/shm_ram_1r1w.sv \
               rtl/shm_vol_pkg.sv rtl/shm_vol_cms.sv dv/unit/vol_cms/tb_vol_cms_pkg.sv dv/unit/vol_cms/tb_vol_cms.sv

.PHONY: vol-unit-cms $(addprefix vol-unit-,$(VOL_CMS_RUNS))

vol-unit-cms: $(addprefix vol-unit-,$(VOL_CMS_RUNS))

# each run records PASS or FAIL in its result.txt and fails on FAIL
$(addprefix vol-unit-,$(VOL_CMS_RUNS)): vol-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@rm -f $(BUILD)/unit/$*/result.txt
	@if $(VOL_CMS_VLT) --top-module tb_vol_cms --Mdir $(BUILD)/unit/$* -o tb \
	     $(if $(filter %_formal,$*),+define+SHM_VOL_SIZE_FORMAL) $(VOL_CMS_SRC) > $(BUILD)/unit/$*/build.log 2>&1; then \
	   if $(BUILD)/unit/$*/tb +verilator+rand+reset+2 +verilator+seed+1 > $(BUILD)/unit/$*/run.log 2>&1; then \
	     echo "PASS unit_$*" > $(BUILD)/unit/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(BUILD)/unit/$*/run.log)" > $(BUILD)/unit/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(BUILD)/unit/$*/result.txt; fi
	@cat $(BUILD)/unit/$*/result.txt
	@grep -q '^PASS' $(BUILD)/unit/$*/result.txt
