# the meter's sketch and policer units at the full and formal sizes
# -O1 for the reason given in dv/unit/unit.mk
UNIT_CFLAGS ?= -O1
VOL_UNIT_VLT := verilator --binary --timing --assert -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
                -O3 -CFLAGS $(UNIT_CFLAGS) --timescale 1ns/1ps -j 2
VOL_UNIT_DIR := $(or $(BUILD),build)/unit
VOL_CMS_RUNS := vol_cms_full vol_cms_formal
VOL_POL_RUNS := vol_pol_full vol_pol_formal

VOL_UNIT_RTL := $(shell cat rtl/shm_models.f) rtl/shm_rf_1r1w.sv rtl/shm_ram_1rw.sv rtl/shm_ram_1r1w.sv \
                rtl/shm_vol_pkg.sv
VOL_CMS_SRC := $(VOL_UNIT_RTL) rtl/shm_vol_cms.sv dv/unit/vol_cms/tb_vol_cms_pkg.sv dv/unit/vol_cms/tb_vol_cms.sv
VOL_POL_SRC := $(VOL_UNIT_RTL) rtl/shm_vol_pol_decide.sv rtl/shm_vol_pol.sv \
               dv/unit/vol_pol/tb_vol_pol_pkg.sv dv/unit/vol_pol/tb_vol_pol.sv

vol_unit_src = $(if $(filter vol_cms_%,$(1)),$(VOL_CMS_SRC),$(VOL_POL_SRC))
vol_unit_top = $(if $(filter vol_cms_%,$(1)),tb_vol_cms,tb_vol_pol)

.PHONY: vol-unit-cms vol-unit-pol $(addprefix vol-unit-,$(VOL_CMS_RUNS) $(VOL_POL_RUNS))

vol-unit-cms: $(addprefix vol-unit-,$(VOL_CMS_RUNS))

vol-unit-pol: $(addprefix vol-unit-,$(VOL_POL_RUNS))

# each run records PASS or FAIL in its result.txt and fails on FAIL
$(addprefix vol-unit-,$(VOL_CMS_RUNS) $(VOL_POL_RUNS)): vol-unit-%:
	@mkdir -p $(VOL_UNIT_DIR)/$*
	@rm -f $(VOL_UNIT_DIR)/$*/result.txt
	@if $(VOL_UNIT_VLT) --top-module $(call vol_unit_top,$*) --Mdir $(VOL_UNIT_DIR)/$* -o tb \
	     $(if $(filter %_formal,$*),+define+SHM_VOL_SIZE_FORMAL) $(call vol_unit_src,$*) \
	     > $(VOL_UNIT_DIR)/$*/build.log 2>&1; then \
	   if $(VOL_UNIT_DIR)/$*/tb +verilator+rand+reset+2 +verilator+seed+1 > $(VOL_UNIT_DIR)/$*/run.log 2>&1; then \
	     echo "PASS unit_$*" > $(VOL_UNIT_DIR)/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(VOL_UNIT_DIR)/$*/run.log)" \
	     > $(VOL_UNIT_DIR)/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(VOL_UNIT_DIR)/$*/result.txt; fi
	@cat $(VOL_UNIT_DIR)/$*/result.txt
	@grep -q '^PASS' $(VOL_UNIT_DIR)/$*/result.txt
