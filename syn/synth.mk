FLOW_HOME ?= /opt/orfs/flow

SYN_OUT     := $(BUILD)/synth
SYN_PDK_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELLS   := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
               SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
SYN_MACROS  := fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
SYN_ENV     := TMPDIR=/tmp SHM_SYN_LIB=$(SYN_OUT)/lib SHM_SYN_OUT=$(SYN_OUT) SHM_SYN_MACROS="$(SYN_MACROS)"
VOL_SYN_OUT := $(BUILD)/vol_synth
VOL_SYN_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeregfile_64x64
VOL_SYN_ENV := TMPDIR=/tmp SHM_SYN_LIB=$(VOL_SYN_OUT)/lib SHM_SYN_OUT=$(VOL_SYN_OUT) \
               SHM_SYN_MACROS="$(VOL_SYN_MACROS)" SHM_SYN_TOP=shm_vol_top \
               SHM_SYN_FILES=rtl/shm_vol.f

# unpack the liberty files of the cells and of macros $(2), by default the scan detector's, into
# folder $(1)
define syn_libs
	mkdir -p $(1)
	@set -e; for c in $(SYN_CELLS); do \
	  f=$(SYN_PDK_LIB)/asap7sc7p5t_$$c.lib; \
	  if [ -f $$f.gz ]; then zcat $$f.gz > $(1)/asap7sc7p5t_$$c.lib; else cp $$f $(1)/; fi; \
	done
	@set -e; for m in $(or $(2),$(SYN_MACROS)); do cp $(SYN_PDK_LIB)/$$m.lib $(1)/; done
endef

.PHONY: synth scan-synth vol-synth

# every block in turn, so that one synthesis at a time holds the memory, and a failed block does
# not stop the others
synth:
	@status=0; for target in scan-synth vol-synth syn-synth; do \
	  $(MAKE) --no-print-directory $$target || { echo "$$target failed"; status=1; }; \
	done; exit $$status

scan-synth:
	rm -rf $(SYN_OUT)
	$(call syn_libs,$(SYN_OUT)/lib,$(SYN_MACROS))
	$(SYN_ENV) yosys -q -l $(SYN_OUT)/yosys.log -c syn/synth.tcl
	set -o pipefail; $(SYN_ENV) sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_OUT)/sta.log
	@grep -q '^PASS:' $(SYN_OUT)/sta.log

vol-synth:
	rm -rf $(VOL_SYN_OUT)
	$(call syn_libs,$(VOL_SYN_OUT)/lib,$(VOL_SYN_MACROS))
	$(VOL_SYN_ENV) yosys -q -l $(VOL_SYN_OUT)/yosys.log -c syn/synth.tcl
	set -o pipefail; $(VOL_SYN_ENV) sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(VOL_SYN_OUT)/sta.log
	@grep -q '^PASS:' $(VOL_SYN_OUT)/sta.log
