PNR_UNITS     := shm_sketch shm_bl shm_evt shm_cfg shm_hash shm_key shm_age
VOL_PNR_UNITS := shm_vol_cms shm_vol_pol shm_evt shm_vol_cost shm_vol_cfg shm_vol_hash shm_vol_key \
                 shm_vol_age
PNR_OUT       := $(abspath $(BUILD))/pnr
VOL_PNR_OUT   := $(abspath $(BUILD))/vol_pnr
PNR_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=4

.PHONY: pnr scan-pnr pnr-check pnr-cells pnr-paths vol-pnr vol-pnr-check vol-pnr-cells vol-pnr-paths

# layout of units $(3) of block $(1) into folder $(2)
# A unit whose flow stops still goes to the check, which then fails it on its missing reports.
define pnr_run
	@for unit in $(3); do \
	  echo "pnr $$unit"; \
	  mkdir -p $(2)/$$unit; \
	  ( cd $(2)/$$unit && \
	    $(PNR_FLOW) BLOCK=$(1) UNIT=$$unit > flow.log 2>&1 && \
	    $(PNR_FLOW) BLOCK=$(1) UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl \
	      RUN_LOG_NAME_STEM=7_corners > corners.log 2>&1 ) || echo "pnr $$unit stopped, see $(2)/$$unit"; \
	done
endef

# synthesis only, for the cell count of top $(3) and units $(4) of block $(1) in folder $(2)
define pnr_cells
	@status=0; for unit in $(3) $(4); do \
	  mkdir -p $(2)/$$unit; \
	  if ! ( cd $(2)/$$unit && $(PNR_FLOW) BLOCK=$(1) UNIT=$$unit synth > synth.log 2>&1 ); then \
	    echo "$$unit synthesis failed, see $(2)/$$unit/synth.log"; status=1; continue; \
	  fi; \
	  stat=$(2)/$$unit/reports/asap7/$$unit/base/synth_stat.txt; \
	  cells=$$(awk '$$NF == "cells" {print $$1; exit}' $$stat); \
	  macros=$$(awk '$$NF ~ /^fake/ {n += $$1} END {print n + 0}' $$stat); \
	  area=$$(awk '/Chip area/ {print $$NF; exit}' $$stat); \
	  echo "$$unit cells=$$cells macros=$$macros area=$$area"; \
	done; exit $$status
endef

# Paths between units $(5) of top $(3) of block $(1), from the flow's synthesis with every
# unit kept as its own module, into folder $(2). Ports $(4) take budgets whatever their figures.
# The size threshold keeps the units whole and merges the shared modules into them. Units laid
# out under an alias name it in $(6), in the order of $(5). A top that is itself a unit of its
# block names its entry of syn/pnr_budgets.tcl in $(7), and its ports keep those budgets. $(8)
# replaces the size threshold where a unit is smaller than it.
define pnr_paths
	mkdir -p $(2)
	cd $(2) && $(PNR_FLOW) BLOCK=$(1) UNIT=$(3) SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=$(or $(8),5000) \
	  synth > synth.log 2>&1
	SHM_PATHS_TOP=$(3) SHM_PATHS_BLOCK=$(1) SHM_PATHS_NAMED="$(4)" SHM_PATHS_UNITS="$(5)" \
	  SHM_PATHS_ALIASES="$(6)" SHM_PATHS_OUTER="$(7)" SHM_PNR_BUDGETS=$(CURDIR)/syn/pnr_budgets.tcl \
	  SHM_PATHS_NETLIST=$(2)/results/asap7/$(3)/base/1_2_yosys.v \
	  SHM_PATHS_REPORT=$(2)/paths.txt SHM_PATHS_BUDGETS=$(2)/budgets.txt \
	  SHM_PATHS_LIBS="$$(ls $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib* | sort) \
	    $$(ls $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)" \
	  sta -no_splash -exit syn/pnr_paths.tcl > $(2)/paths.log 2>&1
	cat $(2)/paths.txt
endef

# instances of the units in their tops
PNR_INSTANCES     := u_sketch u_bl u_evt u_cfg u_hash u_key u_age
VOL_PNR_INSTANCES := u_cms u_pol u_evt u_cost u_cfg u_hash u_key u_age

# the S4 lookup and the S8 decision of the scan detector, the cross and listed flags of the meter
PNR_NAMED     := u_bl.i_s4 u_bl.o_s4_listed u_sketch.o_s8_insert_req u_bl.i_s8_insert_req
VOL_PNR_NAMED := u_cms.o_s8_cross u_pol.i_s8_cross u_pol.o_s8_listed u_cms.i_s8_listed

PNR_LIST     = $(or $(UNIT),$(PNR_UNITS))
VOL_PNR_LIST = $(or $(UNIT),$(VOL_PNR_UNITS))

# Without UNIT every unit of every block is laid out in turn, and then each block's check runs. The
# target fails when any unit of any block misses. With UNIT it lays out that unit of the scan
# detector, as scan-pnr does.
pnr:
ifeq ($(UNIT),)
	$(call pnr_run,shm,$(PNR_OUT),$(PNR_UNITS))
	$(call pnr_run,vol,$(VOL_PNR_OUT),$(VOL_PNR_UNITS))
	$(call pnr_run,syn,$(SYN_PNR_OUT),$(SYN_PNR_UNITS))
	@status=0; for check in pnr-check vol-pnr-check syn-pnr-check; do \
	  $(MAKE) --no-print-directory $$check || status=1; \
	done; exit $$status
else
	$(MAKE) --no-print-directory scan-pnr
endif

scan-pnr:
	$(call pnr_run,shm,$(PNR_OUT),$(PNR_LIST))
	$(MAKE) --no-print-directory pnr-check

pnr-check:
	python3 syn/pnr_check.py $(PNR_OUT) $(PNR_LIST)

pnr-cells:
	$(call pnr_cells,shm,$(PNR_OUT),shm_top,$(PNR_UNITS))

pnr-paths:
	$(call pnr_paths,shm,$(PNR_OUT)/paths,shm_top,$(PNR_NAMED),$(PNR_INSTANCES))

vol-pnr:
	$(call pnr_run,vol,$(VOL_PNR_OUT),$(VOL_PNR_LIST))
	$(MAKE) --no-print-directory vol-pnr-check

vol-pnr-check:
	python3 syn/pnr_check.py $(VOL_PNR_OUT) $(VOL_PNR_LIST)

vol-pnr-cells:
	$(call pnr_cells,vol,$(VOL_PNR_OUT),shm_vol_top,$(VOL_PNR_UNITS))

vol-pnr-paths:
	$(call pnr_paths,vol,$(VOL_PNR_OUT)/paths,shm_vol_top,$(VOL_PNR_NAMED),$(VOL_PNR_INSTANCES))
