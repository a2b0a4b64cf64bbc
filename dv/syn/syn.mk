SYN_BUILD := $(or $(BUILD),build)

# the testbench is the scan detector's, built on the proxy's file list
ifndef tb_verilate
include dv/tb/tb.mk
endif
SYN_VERILATE := $(call tb_verilate,-f rtl/shm_models.f -f rtl/shm_syn.f -f dv/syn/tb/tb.f)
SYN_TB_SOURCES := $(call tb_sources,dv/syn/tb/tb.f) rtl/shm_syn.f
SYN_JOBS ?= $(shell nproc)

include dv/unit/syn_unit.mk

# the coverage stage runs every unit testbench and scenario of syn-test with assertions on, so
# syn-test is not a stage of make ci
CI_COVERAGE += syn-coverage

.PHONY: syn-tb syn-test

syn-tb: $(SYN_BUILD)/syn_tb/Vtb_top $(SYN_BUILD)/syn_tb_formal/Vtb_top

$(SYN_BUILD)/syn_tb/Vtb_top: $(SYN_TB_SOURCES)
	@mkdir -p $(dir $@)
	$(SYN_VERILATE) -Mdir $(SYN_BUILD)/syn_tb -o Vtb_top

$(SYN_BUILD)/syn_tb_formal/Vtb_top: $(SYN_TB_SOURCES)
	@mkdir -p $(dir $@)
	$(SYN_VERILATE) +define+SHM_SYN_SIZE_FORMAL -Mdir $(SYN_BUILD)/syn_tb_formal -o Vtb_top

# the runner runs the model's self-check first, and takes the unit results with the known failures
syn-test: $(addprefix syn-unit-record-,$(SYN_UNIT_RUNS)) syn-tb
	python3 dv/syn/run_tests.py --sim $(abspath $(SYN_BUILD))/syn_tb/Vtb_top \
	  --sim-formal $(abspath $(SYN_BUILD))/syn_tb_formal/Vtb_top \
	  --out $(abspath $(SYN_BUILD))/syn_tests --jobs $(SYN_JOBS) \
	  --unit-results $(foreach run,$(SYN_UNIT_RUNS),$(SYN_UNIT_DIR)/$(run)/result.txt)

include dv/syn/cov.mk
include dv/syn/mutants.mk
