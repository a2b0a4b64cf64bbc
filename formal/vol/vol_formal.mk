VOL_FORMAL_BUILD   := $(or $(BUILD),build)/vol_formal
VOL_FORMAL_GROUPS  := vol_cms vol_cms_rule vol_pol vol_skip vol_keys vol_expiry vol_release vol_verdict vol_commit \
                      vol_decide vol_records
VOL_FORMAL_SOURCES := $(shell cat rtl/shm_vol.f) formal/vol/shm_vol_shadow.sv formal/vol/shm_vol_pol_ref.sv \
                      formal/vol/shm_vol_record_chk.sv formal/vol/shm_vol_formal.sv
VOL_FORMAL_RESULTS := $(VOL_FORMAL_GROUPS:%=$(VOL_FORMAL_BUILD)/%.result)

.PHONY: vol-formal

# every group is run before the verdict, so one failure does not hide another
vol-formal: $(VOL_FORMAL_RESULTS)
	@cat $(VOL_FORMAL_RESULTS)
	@python3 formal/verdict.py $(VOL_FORMAL_RESULTS)

# sby exits non-zero on a failure, an error and a timeout, so only PASS is recorded as a pass.
# it runs inside formal/vol/ because the [files] paths are relative to that folder
$(VOL_FORMAL_BUILD)/%.result: formal/vol/%.sby $(VOL_FORMAL_SOURCES)
	@mkdir -p $(VOL_FORMAL_BUILD)
	@start=$$(date +%s); \
	if (cd formal/vol && sby -f -d $(abspath $(VOL_FORMAL_BUILD))/$* $*.sby) > $(VOL_FORMAL_BUILD)/$*.log 2>&1; then status=PASS; \
	else status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(VOL_FORMAL_BUILD)/$*.log | tail -n 1); \
	  status=$${status:-ERROR}; [ "$$status" != PASS ] || status=ERROR; fi; \
	times > $@.times; \
	printf '%-12s %s %s s, processor time %s s\n' $* "$$status" $$(( $$(date +%s) - start )) \
	  $$($(call times_seconds,$@.times)) > $@

$(VOL_FORMAL_BUILD)/vol_skip.result: formal/vol/shm_vol_formal_one_set.sv
