# One proxy unit alone, at the full size unless SYN_UNIT_DEFINES names a size define, with the
# block's synthesis and timing scripts. The file list holds the proxy's files that exist so far.
SYN_UNIT_OUT     = $(BUILD)/syn_unit/$(UNIT)
SYN_UNIT_MACROS ?=
SYN_UNIT_DEFINES ?=
SYN_UNIT_ENV     = TMPDIR=/tmp SHM_SYN_LIB=$(SYN_UNIT_OUT)/lib SHM_SYN_OUT=$(SYN_UNIT_OUT) \
                   SHM_SYN_MACROS="$(SYN_UNIT_MACROS)" SHM_SYN_TOP=$(UNIT) \
                   SHM_SYN_FILES=$(SYN_UNIT_OUT)/files.f SHM_SYN_DEFINES="$(SYN_UNIT_DEFINES)"

.PHONY: syn-unit-synth

syn-unit-synth:
	@test -n "$(UNIT)" || { echo "syn-unit-synth needs UNIT, for example UNIT=shm_syn_sip"; exit 1; }
	rm -rf $(SYN_UNIT_OUT)
	$(call syn_libs,$(SYN_UNIT_OUT)/lib,$(SYN_UNIT_MACROS))
	printf '%s\n' $(wildcard $(shell cat rtl/shm_syn.f)) > $(SYN_UNIT_OUT)/files.f
	$(SYN_UNIT_ENV) yosys -q -l $(SYN_UNIT_OUT)/yosys.log -c syn/synth.tcl
	set -o pipefail; $(SYN_UNIT_ENV) sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_UNIT_OUT)/sta.log
	@grep -q '^PASS:' $(SYN_UNIT_OUT)/sta.log
