# the initial block of a unit testbench becomes one C++ function of tens of thousands of lines, which
# gcc builds in about 60% of the time at -O1 for a run about 1.6 times as long as at -O2
UNIT_CFLAGS ?= -O1

# the rtl is linted by the lint target; unit testbenches compile the shared packages whole but use
# only part of them
UNIT_VLT := verilator --binary --timing --assert -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
            -O3 -CFLAGS $(UNIT_CFLAGS) --timescale 1ns/1ps -j 0
UNIT_DIR := $(BUILD)/unit
UNIT_RUNS := ram sketch_full sketch_formal bl_full bl_formal

unit_name = $(word 1,$(subst _, ,$(1)))
unit_src_ram = $(MODELS) rtl/shm_rf_1r1w.sv rtl/shm_ram_1rw.sv rtl/shm_ram_1r1w.sv dv/unit/ram/tb_ram_1r1w.sv
unit_src = $(if $(filter ram,$(1)),$(unit_src_ram),$(MODELS) $(RTL) \
             $(wildcard dv/unit/$(call unit_name,$(1))/*_pkg.sv) dv/unit/$(call unit_name,$(1))/tb_$(call unit_name,$(1)).sv)
unit_top = $(if $(filter ram,$(1)),tb_ram_1r1w,tb_$(call unit_name,$(1)))

.PHONY: unit $(addprefix unit-,$(UNIT_RUNS))

# each run records PASS or FAIL in results.txt, which the test runner reads
unit: $(addprefix unit-,$(UNIT_RUNS))

$(addprefix unit-,$(UNIT_RUNS)): unit-%:
	@mkdir -p $(UNIT_DIR)/$*
	@rm -f $(UNIT_DIR)/$*/result.txt
	@if $(UNIT_VLT) --top-module $(call unit_top,$*) --Mdir $(UNIT_DIR)/$* -o tb \
	     $(if $(filter %_formal,$*),+define+SHM_SIZE_FORMAL) $(call unit_src,$*) > $(UNIT_DIR)/$*/build.log 2>&1; then \
	   if $(UNIT_DIR)/$*/tb +verilator+rand+reset+2 +verilator+seed+1 > $(UNIT_DIR)/$*/run.log 2>&1; then \
	     echo "PASS unit_$*" > $(UNIT_DIR)/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(UNIT_DIR)/$*/run.log)" > $(UNIT_DIR)/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(UNIT_DIR)/$*/result.txt; fi
	@cat $(UNIT_DIR)/$*/result.txt

unit-results: unit
	@cat $(addsuffix /result.txt,$(addprefix $(UNIT_DIR)/,$(UNIT_RUNS))) > $(UNIT_DIR)/results.txt
