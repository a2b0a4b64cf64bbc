VOL_COV_DIR := $(abspath $(VOL_BUILD)/vol_cov)
VOL_COV_BIND := dv/vol/cov/shm_vol_cover.sv
VOL_COV_BINS := $(VOL_COV_DIR)/tb/Vtb_top $(VOL_COV_DIR)/tb_formal/Vtb_top
VOL_COV_UNIT_RUNS := $(VOL_CMS_RUNS) $(VOL_POL_RUNS)


.PHONY: vol-coverage vol-cov-prepare $(addprefix vol-cov-unit-,$(VOL_COV_UNIT_RUNS))

vol-coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(PARALLEL) vol-cov-prepare
	@status=0; \
	python3 dv/vol/run_tests.py --sim $(VOL_COV_DIR)/tb/Vtb_top --sim-formal $(VOL_COV_DIR)/tb_formal/Vtb_top \
	  --out $(VOL_COV_DIR)/tests --jobs $(VOL_JOBS) \
	  --unit-results $(addsuffix /result.txt,$(addprefix $(VOL_COV_DIR)/unit/,$(VOL_COV_UNIT_RUNS))) || status=1; \
	python3 dv/cov/report.py --runs $(VOL_COV_DIR)/tests/*/ $(addprefix $(VOL_COV_DIR)/unit/,$(VOL_COV_UNIT_RUNS)) \
	  --merged $(VOL_COV_DIR)/merged.dat --annotate $(VOL_COV_DIR)/annotate \
	  --exclusions dv/cov/exclusions.txt dv/vol/cov/exclusions.txt --file-list rtl/shm_vol.f \
	  --covers $(VOL_COV_BIND) || status=1; \
	exit $$status

vol-cov-prepare: $(VOL_COV_BINS) $(addprefix vol-cov-unit-,$(VOL_COV_UNIT_RUNS))
	@rm -rf $(VOL_COV_DIR)/tests

$(VOL_COV_DIR)/tb/Vtb_top: $(VOL_TB_SOURCES) $(VOL_COV_BIND)
	@mkdir -p $(VOL_COV_DIR)
	$(VOL_VERILATE) $(COV_FLAGS) $(VLT_SPLIT) $(VOL_COV_BIND) -Mdir $(VOL_COV_DIR)/tb -o Vtb_top \
	  > $(VOL_COV_DIR)/tb.log 2>&1 || { tail -n 20 $(VOL_COV_DIR)/tb.log; exit 1; }

$(VOL_COV_DIR)/tb_formal/Vtb_top: $(VOL_TB_SOURCES) $(VOL_COV_BIND)
	@mkdir -p $(VOL_COV_DIR)
	$(VOL_VERILATE) $(COV_FLAGS) $(VLT_SPLIT) +define+SHM_VOL_SIZE_FORMAL $(VOL_COV_BIND) -Mdir $(VOL_COV_DIR)/tb_formal \
	  -o Vtb_top > $(VOL_COV_DIR)/tb_formal.log 2>&1 || { tail -n 20 $(VOL_COV_DIR)/tb_formal.log; exit 1; }

# the unit testbenches are rebuilt with coverage but without the cover points, which bind into the
# top level only. a run records PASS or FAIL and leaves its coverage data in its own folder. the build
# is split by module, because the unit rows of the mutant table repeat it with one module changed.
$(addprefix vol-cov-unit-,$(VOL_COV_UNIT_RUNS)): vol-cov-unit-%:
	@mkdir -p $(VOL_COV_DIR)/unit/$*
	@rm -f $(VOL_COV_DIR)/unit/$*/result.txt $(VOL_COV_DIR)/unit/$*/coverage.dat
	@if $(VOL_UNIT_VLT) $(COV_FLAGS) $(VLT_SPLIT) --top-module $(call vol_unit_top,$*) \
	     --Mdir $(VOL_COV_DIR)/unit/$* -o tb $(if $(filter %_formal,$*),+define+SHM_VOL_SIZE_FORMAL) \
	     $(call vol_unit_src,$*) > $(VOL_COV_DIR)/unit/$*/build.log 2>&1; then \
	   if (cd $(VOL_COV_DIR)/unit/$* && ./tb +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1); then \
	     echo "PASS unit_$*" > $(VOL_COV_DIR)/unit/$*/result.txt; \
	   else echo "FAIL unit_$* $$(grep -m 1 -E 'passed|Assertion|Error' $(VOL_COV_DIR)/unit/$*/run.log)" \
	     > $(VOL_COV_DIR)/unit/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(VOL_COV_DIR)/unit/$*/result.txt; fi
	@cat $(VOL_COV_DIR)/unit/$*/result.txt
