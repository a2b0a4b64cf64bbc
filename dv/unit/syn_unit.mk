# the proxy's hash engine and flow table units
UNIT_CFLAGS ?= -O2
SYN_UNIT_VLT := verilator --binary --timing --assert -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
                -O3 -CFLAGS $(UNIT_CFLAGS) --timescale 1ns/1ps -j 2
SYN_UNIT_DIR := $(or $(BUILD),build)/unit
SYN_SIP_RUNS := syn_sip_full
SYN_FLOW_RUNS := syn_flow_full syn_flow_formal
SYN_UNIT_RUNS := $(SYN_SIP_RUNS) $(SYN_FLOW_RUNS)
SYN_SIP_VECTORS := 256

# the units may be split into more files, so their lists follow the proxy's file list
SYN_SIP_RTL := $(filter rtl/shm_syn_sip%.sv,$(shell cat rtl/shm_syn.f))
SYN_FLOW_RTL := $(filter rtl/shm_syn_flow%.sv rtl/shm_syn_decide%.sv,$(shell cat rtl/shm_syn.f))
SYN_SIP_SRC := rtl/shm_syn_pkg.sv $(SYN_SIP_RTL) dv/unit/tb_random_pkg.sv dv/unit/syn_sip/tb_syn_sip_pkg.sv \
               dv/unit/syn_sip/tb_syn_sip.sv
SYN_FLOW_SRC := $(shell cat rtl/shm_models.f) rtl/shm_rf_1r1w.sv rtl/shm_ram_1rw.sv rtl/shm_ram_1r1w.sv \
                rtl/shm_syn_pkg.sv $(SYN_FLOW_RTL) dv/unit/tb_random_pkg.sv dv/unit/syn_flow/tb_syn_flow_pkg.sv \
                dv/unit/syn_flow/tb_syn_flow.sv

syn_unit_src = $(if $(filter syn_sip_%,$(1)),$(SYN_SIP_SRC),$(SYN_FLOW_SRC))
syn_unit_top = $(if $(filter syn_sip_%,$(1)),tb_syn_sip,tb_syn_flow)
syn_unit_args = $(if $(filter syn_sip_%,$(1)),+vectors=$(SYN_UNIT_DIR)/$(1)/vectors.txt)

.PHONY: syn-unit syn-unit-sip syn-unit-flow $(addprefix syn-unit-,$(SYN_UNIT_RUNS)) \
        $(addprefix syn-unit-record-,$(SYN_UNIT_RUNS))

syn-unit: syn-unit-sip syn-unit-flow

syn-unit-sip: $(addprefix syn-unit-,$(SYN_SIP_RUNS))

syn-unit-flow: $(addprefix syn-unit-,$(SYN_FLOW_RUNS))

# the engine's vectors come from the model's hash, which must agree with the siphash24 package
$(addprefix syn-unit-record-,$(SYN_SIP_RUNS)): syn-unit-record-%: $(SYN_UNIT_DIR)/%/vectors.txt

$(SYN_UNIT_DIR)/%/vectors.txt: dv/unit/syn_sip/sip_vectors.py dv/syn/model/syn_sip.py
	@mkdir -p $(dir $@)
	python3 dv/unit/syn_sip/sip_vectors.py --out $@ --count $(SYN_SIP_VECTORS) --seed 1

# a run records PASS or FAIL in its result.txt, which the scenario runner reads with the known
# failures, and syn-unit-<run> fails on FAIL
$(addprefix syn-unit-record-,$(SYN_UNIT_RUNS)): syn-unit-record-%:
	@mkdir -p $(SYN_UNIT_DIR)/$*
	@rm -f $(SYN_UNIT_DIR)/$*/result.txt
	@if $(SYN_UNIT_VLT) --top-module $(call syn_unit_top,$*) --Mdir $(SYN_UNIT_DIR)/$* -o tb \
	     $(if $(filter %_formal,$*),+define+SHM_SYN_SIZE_FORMAL) $(call syn_unit_src,$*) \
	     > $(SYN_UNIT_DIR)/$*/build.log 2>&1; then \
	   if $(SYN_UNIT_DIR)/$*/tb +verilator+rand+reset+2 +verilator+seed+1 $(call syn_unit_args,$*) \
	       > $(SYN_UNIT_DIR)/$*/run.log 2>&1; then \
	     echo "PASS unit_$*" > $(SYN_UNIT_DIR)/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(SYN_UNIT_DIR)/$*/run.log)" \
	     > $(SYN_UNIT_DIR)/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(SYN_UNIT_DIR)/$*/result.txt; fi
	@cat $(SYN_UNIT_DIR)/$*/result.txt

$(addprefix syn-unit-,$(SYN_UNIT_RUNS)): syn-unit-%: syn-unit-record-%
	@grep -q '^PASS' $(SYN_UNIT_DIR)/$*/result.txt
