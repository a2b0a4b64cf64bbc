# the proxy, on its own file list
SYN_RTL       := $(shell cat rtl/shm_syn.f)
SYN_VLT_LINT  := verilator --lint-only -Wall --top-module shm_syn_top
SYN_LINT_RUNS := $(foreach p,$(PROFILES),syn-lint-verilator-$(p) syn-lint-slang-$(p))
syn_size_define = $(if $(filter LAYOUT,$(1)),SHM_SYN_SIZE_LAYOUT,$(if $(filter FORMAL,$(1)),SHM_SYN_SIZE_FORMAL))

CI_LINT += syn-lint
CI_ELAB += syn-elab

.PHONY: syn-lint syn-elab $(SYN_LINT_RUNS)

syn-lint: $(SYN_LINT_RUNS)

$(addprefix syn-lint-verilator-,$(PROFILES)): syn-lint-verilator-%:
	@echo "syn-lint verilator $*"
	@$(SYN_VLT_LINT) $(addprefix +define+,$(call syn_size_define,$*)) $(MODELS) $(SYN_RTL)

$(addprefix syn-lint-slang-,$(PROFILES)): syn-lint-slang-%:
	@mkdir -p $(LINT_DIR)
	@echo "syn-lint slang $*"
	@slang --top shm_syn_top $(addprefix -D ,$(call syn_size_define,$*)) $(MODELS) $(SYN_RTL) \
	  > $(LINT_DIR)/syn_slang_$*.log 2>&1 || { cat $(LINT_DIR)/syn_slang_$*.log; exit 1; }
	@grep -q "0 errors, 0 warnings" $(LINT_DIR)/syn_slang_$*.log || { cat $(LINT_DIR)/syn_slang_$*.log; exit 1; }

syn-elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/syn_elab.log -s syn/elab_syn.ys
