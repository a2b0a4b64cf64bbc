FORMAL_BUILD   := $(or $(BUILD),build)/formal
FORMAL_GROUPS  := forward verdict blkey expiry release commit
FORMAL_SOURCES := $(shell cat rtl/shm.f) formal/shm_shadow.sv formal/shm_formal.sv
FORMAL_RESULTS := $(FORMAL_GROUPS:%=$(FORMAL_BUILD)/%.result)

.PHONY: formal

# every group is run before the verdict, so one failure does not hide another
formal: $(FORMAL_RESULTS)
	@cat $(FORMAL_RESULTS)
	@python3 formal/verdict.py $(FORMAL_RESULTS)

# sby exits non-zero on a failure, an error and a timeout, so only PASS is recorded as a pass.
# it runs inside formal/ because the [files] paths are relative to that folder
$(FORMAL_BUILD)/%.result: formal/%.sby $(FORMAL_SOURCES)
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	if (cd formal && sby -f -d $(abspath $(FORMAL_BUILD))/$* $*.sby) > $(FORMAL_BUILD)/$*.log 2>&1; then status=PASS; \
	else status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	  status=$${status:-ERROR}; [ "$$status" != PASS ] || status=ERROR; fi; \
	times > $@.times; \
	printf '%-8s %s %s s, processor time %s s\n' $* "$$status" $$(( $$(date +%s) - start )) \
	  $$($(call times_seconds,$@.times)) > $@
