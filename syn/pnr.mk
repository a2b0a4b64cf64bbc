PNR_UNITS := shm_sketch shm_bl shm_evt shm_cfg shm_hash shm_key shm_age
PNR_OUT   := $(abspath $(BUILD))/pnr
PNR_LIST   = $(or $(UNIT),$(PNR_UNITS))
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=4

.PHONY: pnr pnr-check pnr-cells

# A unit whose flow stops still goes to the check, which then fails it on its missing reports.
pnr:
	@for unit in $(PNR_LIST); do \
	  echo "pnr $$unit"; \
	  mkdir -p $(PNR_OUT)/$$unit; \
	  ( cd $(PNR_OUT)/$$unit && \
	    $(PNR_FLOW) UNIT=$$unit > flow.log 2>&1 && \
	    $(PNR_FLOW) UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl \
	      RUN_LOG_NAME_STEM=7_corners > corners.log 2>&1 ) || echo "pnr $$unit stopped, see $(PNR_OUT)/$$unit"; \
	done
	$(MAKE) --no-print-directory pnr-check

pnr-check:
	python3 syn/pnr_check.py $(PNR_OUT) $(PNR_LIST)

# synthesis only, for the cell count of the whole block and of each unit
pnr-cells:
	@status=0; for unit in shm_top $(PNR_UNITS); do \
	  mkdir -p $(PNR_OUT)/$$unit; \
	  if ! ( cd $(PNR_OUT)/$$unit && $(PNR_FLOW) UNIT=$$unit synth > synth.log 2>&1 ); then \
	    echo "$$unit synthesis failed, see $(PNR_OUT)/$$unit/synth.log"; status=1; continue; \
	  fi; \
	  stat=$(PNR_OUT)/$$unit/reports/asap7/$$unit/base/synth_stat.txt; \
	  cells=$$(awk '$$NF == "cells" {print $$1; exit}' $$stat); \
	  macros=$$(awk '$$NF ~ /^fake/ {n += $$1} END {print n + 0}' $$stat); \
	  area=$$(awk '/Chip area/ {print $$NF; exit}' $$stat); \
	  echo "$$unit cells=$$cells macros=$$macros area=$$area"; \
	done; exit $$status
