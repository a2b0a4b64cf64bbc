# the meter's policer unit at the full and formal sizes
UNIT_CFLAGS ?= -O2
VOL_POL_VLT := verilator --binary --timing --assert -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
               -O3 -CFLAGS $(UNIT_CFLAGS) --timescale 1ns/1ps -j 2
VOL_POL_RUNS := vol_pol_full vol_pol_formal
VOL_POL_DIR := $(or $(BUILD),build)/unit
VOL_POL_SRC := $(shell cat rtl/shm_models.f) rtl/shm_rf_1r1w.sv rtl/shm_ram_1rw.sv rtl/shm_ram_1r1w.sv \
               rtl/shm_vol_pkg.sv rtl/shm_vol_pol_decide.sv rtl/shm_vol_pol.sv \
               dv/unit/vol_pol/tb_vol_pol_pkg.sv dv/unit/vol_pol/tb_vol_pol.sv

.PHONY: vol-unit-pol $(addprefix vol-unit-,$(VOL_POL_RUNS))

vol-unit-pol: $(addprefix vol-unit-,$(VOL_POL_RUNS))

# each run records PASS or FAIL in its result.txt and fails on FAIL
$(addprefix vol-unit-,$(VOL_POL_RUNS)): vol-unit-%:
	@mkdir -p $(VOL_POL_DIR)/$*
	@rm -f $(VOL_POL_DIR)/$*/result.txt
	@if $(VOL_POL_VLT) --top-module tb_vol_pol --Mdir $(VOL_POL_DIR)/$* -o tb \
	     $(if $(filter %_formal,$*),+define+SHM_VOL_SIZE_FORMAL) $(VOL_POL_SRC) > $(VOL_POL_DIR)/$*/build.log 2>&1; then \
	   if $(VOL_POL_DIR)/$*/tb +verilator+rand+reset+2 +verilator+seed+1 > $(VOL_POL_DIR)/$*/run.log 2>&1; then \
	     echo "PASS unit_$*" > $(VOL_POL_DIR)/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(VOL_POL_DIR)/$*/run.log)" > $(VOL_POL_DIR)/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(VOL_POL_DIR)/$*/result.txt; fi
	@cat $(VOL_POL_DIR)/$*/result.txt
	@grep -q '^PASS' $(VOL_POL_DIR)/$*/result.txt
