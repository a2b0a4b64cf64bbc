SYN_COV_DIR := $(abspath $(SYN_BUILD)/syn_cov)
SYN_COV_BIND := dv/syn/cov/shm_syn_cover.sv
SYN_COV_BINS := $(SYN_COV_DIR)/tb/Vtb_top $(SYN_COV_DIR)/tb_formal/Vtb_top
SYN_COV_FLAGS := --coverage-line --coverage-user

.PHONY: syn-coverage syn-cov-prepare $(addprefix syn-cov-unit-,$(SYN_UNIT_RUNS))

# the report passes only at full line and branch coverage with every cover point hit
syn-coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(PARALLEL) syn-cov-prepare
	@status=0; \
	python3 dv/syn/run_tests.py --sim $(SYN_COV_DIR)/tb/Vtb_top --sim-formal $(SYN_COV_DIR)/tb_formal/Vtb_top \
	  --out $(SYN_COV_DIR)/tests --jobs $(SYN_JOBS) \
	  --unit-results $(addsuffix /result.txt,$(addprefix $(SYN_COV_DIR)/unit/,$(SYN_UNIT_RUNS))) || status=1; \
	python3 dv/cov/report.py --runs $(SYN_COV_DIR)/tests/*/ $(addprefix $(SYN_COV_DIR)/unit/,$(SYN_UNIT_RUNS)) \
	  --merged $(SYN_COV_DIR)/merged.dat --annotate $(SYN_COV_DIR)/annotate \
	  --exclusions dv/syn/cov/exclusions.txt --file-list rtl/shm_syn.f \
	  --covers $(SYN_COV_BIND) --target 100 || status=1; \
	exit $$status

syn-cov-prepare: $(SYN_COV_BINS) $(addprefix syn-cov-unit-,$(SYN_UNIT_RUNS))
	@rm -rf $(SYN_COV_DIR)/tests

$(SYN_COV_DIR)/tb/Vtb_top: $(SYN_TB_SOURCES) $(SYN_COV_BIND)
	@mkdir -p $(SYN_COV_DIR)
	$(SYN_VERILATE) $(SYN_COV_FLAGS) $(SYN_COV_BIND) -Mdir $(SYN_COV_DIR)/tb -o Vtb_top \
	  > $(SYN_COV_DIR)/tb.log 2>&1 || { tail -n 20 $(SYN_COV_DIR)/tb.log; exit 1; }

$(SYN_COV_DIR)/tb_formal/Vtb_top: $(SYN_TB_SOURCES) $(SYN_COV_BIND)
	@mkdir -p $(SYN_COV_DIR)
	$(SYN_VERILATE) $(SYN_COV_FLAGS) +define+SHM_SYN_SIZE_FORMAL $(SYN_COV_BIND) -Mdir $(SYN_COV_DIR)/tb_formal \
	  -o Vtb_top > $(SYN_COV_DIR)/tb_formal.log 2>&1 || { tail -n 20 $(SYN_COV_DIR)/tb_formal.log; exit 1; }

$(SYN_COV_DIR)/unit/%/vectors.txt: dv/unit/syn_sip/sip_vectors.py dv/syn/model/syn_sip.py
	@mkdir -p $(dir $@)
	python3 dv/unit/syn_sip/sip_vectors.py --out $@ --count $(SYN_SIP_VECTORS) --seed 1

$(addprefix syn-cov-unit-,$(SYN_SIP_RUNS)): syn-cov-unit-%: $(SYN_COV_DIR)/unit/%/vectors.txt

# the unit testbenches are rebuilt with coverage but without the cover points, which bind into the
# top level only. a run records PASS or FAIL and leaves its coverage data in its own folder. the build
# is split by module, because the unit rows of the mutant table repeat it with one module changed.
$(addprefix syn-cov-unit-,$(SYN_UNIT_RUNS)): syn-cov-unit-%:
	@mkdir -p $(SYN_COV_DIR)/unit/$*
	@rm -f $(SYN_COV_DIR)/unit/$*/result.txt $(SYN_COV_DIR)/unit/$*/coverage.dat
	@if $(SYN_UNIT_VLT) $(SYN_COV_FLAGS) $(VLT_SPLIT) --top-module $(call syn_unit_top,$*) \
	     --Mdir $(SYN_COV_DIR)/unit/$* -o tb $(if $(filter %_formal,$*),+define+SHM_SYN_SIZE_FORMAL) \
	     $(call syn_unit_src,$*) > $(SYN_COV_DIR)/unit/$*/build.log 2>&1; then \
	   if (cd $(SYN_COV_DIR)/unit/$* && ./tb +verilator+rand+reset+2 +verilator+seed+1 \
	       $(if $(filter syn_sip_%,$*),+vectors=vectors.txt) > run.log 2>&1); then \
	     echo "PASS unit_$*" > $(SYN_COV_DIR)/unit/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(SYN_COV_DIR)/unit/$*/run.log)" \
	     > $(SYN_COV_DIR)/unit/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(SYN_COV_DIR)/unit/$*/result.txt; fi
	@cat $(SYN_COV_DIR)/unit/$*/result.txt
