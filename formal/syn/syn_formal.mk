SYN_FORMAL_BUILD   := $(or $(BUILD),build)/syn_formal
SYN_FORMAL_GROUPS  := syn_forward syn_expiry syn_flows syn_records syn_scan syn_schedule syn_order syn_commit syn_phase \
                      syn_cookie
SYN_FORMAL_SOURCES := $(shell cat rtl/shm_models.f rtl/shm_syn.f) $(wildcard formal/syn/*.sv)
SYN_FORMAL_RESULTS := $(SYN_FORMAL_GROUPS:%=$(SYN_FORMAL_BUILD)/%.result)

.PHONY: syn-formal

# every group is run before the verdict, so one failure does not hide another
syn-formal: $(SYN_FORMAL_RESULTS)
	@cat $(SYN_FORMAL_RESULTS)
	@python3 formal/verdict.py $(SYN_FORMAL_RESULTS)

# sby exits non-zero on a failure, an error and a timeout, so only PASS is recorded as a pass.
# it runs inside formal/syn/ because the [files] paths are relative to that folder
$(SYN_FORMAL_BUILD)/%.result: formal/syn/%.sby $(SYN_FORMAL_SOURCES)
	@mkdir -p $(SYN_FORMAL_BUILD)
	@start=$$(date +%s); \
	if (cd formal/syn && sby -f -d $(abspath $(SYN_FORMAL_BUILD))/$* $*.sby) > $(SYN_FORMAL_BUILD)/$*.log 2>&1; then status=PASS; \
	else status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(SYN_FORMAL_BUILD)/$*.log | tail -n 1); \
	  status=$${status:-ERROR}; [ "$$status" != PASS ] || status=ERROR; fi; \
	times > $@.times; \
	printf '%-12s %s %s s, processor time %s s\n' $* "$$status" $$(( $$(date +%s) - start )) \
	  $$($(call times_seconds,$@.times)) > $@
