COV_DIR := $(abspath $(or $(BUILD),build)/cov)
COV_FLAGS := --coverage-line --coverage-user
COV_BIND := dv/cov/shm_cover.sv
COV_BINS := $(COV_DIR)/tb/Vtb_top $(COV_DIR)/tb_formal/Vtb_top

# the ram unit compiles without shm_pkg, which the cover modules need
cov_unit_src = $(call unit_src,$(1)) $(if $(filter ram,$(1)),,$(COV_BIND))

.PHONY: coverage cov-prepare $(addprefix cov-unit-,$(UNIT_RUNS))

coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(PARALLEL) cov-prepare
	@status=0; \
	cat $(addsuffix /result.txt,$(addprefix $(COV_DIR)/unit/,$(UNIT_RUNS))) > $(COV_DIR)/unit/results.txt || status=1; \
	python3 dv/run_tests.py --sim $(COV_DIR)/tb/Vtb_top --sim-formal $(COV_DIR)/tb_formal/Vtb_top \
	  --out $(COV_DIR)/tests --unit-results $(COV_DIR)/unit/results.txt || status=1; \
	python3 dv/cov/report.py --runs $(COV_DIR)/tests/*/ $(addprefix $(COV_DIR)/unit/,$(UNIT_RUNS)) \
	  --merged $(COV_DIR)/merged.dat --annotate $(COV_DIR)/annotate || status=1; \
	exit $$status

cov-prepare: $(COV_BINS) $(addprefix cov-unit-,$(UNIT_RUNS))
	@rm -rf $(COV_DIR)/tests

# the top-level builds are split by module as well, because the mutant rows repeat them with one
# module changed
$(COV_DIR)/tb/Vtb_top: $(TB_SOURCES) $(COV_BIND)
	@mkdir -p $(COV_DIR)
	$(TB_VERILATE) $(COV_FLAGS) $(VLT_SPLIT) $(COV_BIND) -Mdir $(COV_DIR)/tb -o Vtb_top > $(COV_DIR)/tb.log 2>&1 \
	  || { tail -n 20 $(COV_DIR)/tb.log; exit 1; }

$(COV_DIR)/tb_formal/Vtb_top: $(TB_SOURCES) $(COV_BIND)
	@mkdir -p $(COV_DIR)
	$(TB_VERILATE) $(COV_FLAGS) $(VLT_SPLIT) +define+SHM_SIZE_FORMAL $(COV_BIND) -Mdir $(COV_DIR)/tb_formal -o Vtb_top \
	  > $(COV_DIR)/tb_formal.log 2>&1 || { tail -n 20 $(COV_DIR)/tb_formal.log; exit 1; }

# a unit run records PASS or FAIL and leaves its coverage data in its own folder. the build is split by
# module, because the unit rows of the mutant table repeat it with one module changed.
$(addprefix cov-unit-,$(UNIT_RUNS)): cov-unit-%:
	@mkdir -p $(COV_DIR)/unit/$*
	@rm -f $(COV_DIR)/unit/$*/result.txt $(COV_DIR)/unit/$*/coverage.dat
	@if $(UNIT_VLT) $(COV_FLAGS) $(VLT_SPLIT) --top-module $(call unit_top,$*) --Mdir $(COV_DIR)/unit/$* \
	     -o tb \
	     $(if $(filter %_formal,$*),+define+SHM_SIZE_FORMAL) $(call cov_unit_src,$*) \
	     > $(COV_DIR)/unit/$*/build.log 2>&1; then \
	   if (cd $(COV_DIR)/unit/$* && ./tb +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1); then \
	     echo "PASS unit_$*" > $(COV_DIR)/unit/$*/result.txt; \
	   else echo "FAIL unit_$* $$(tail -n 1 $(COV_DIR)/unit/$*/run.log)" > $(COV_DIR)/unit/$*/result.txt; fi; \
	 else echo "FAIL unit_$* build error" > $(COV_DIR)/unit/$*/result.txt; fi
	@cat $(COV_DIR)/unit/$*/result.txt
