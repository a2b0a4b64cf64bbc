# the proxy as a whole block, and its layout unit by unit
SYN_SYN_OUT     := $(BUILD)/syn_synth
SYN_SYN_MACROS  := fakeram7_256x256 fakeregfile_64x64
SYN_SYN_DEFINES ?=
SYN_SYN_ENV     := TMPDIR=/tmp SHM_SYN_LIB=$(SYN_SYN_OUT)/lib SHM_SYN_OUT=$(SYN_SYN_OUT) \
                   SHM_SYN_MACROS="$(SYN_SYN_MACROS)" SHM_SYN_TOP=shm_syn_top \
                   SHM_SYN_FILES=rtl/shm_syn.f SHM_SYN_DEFINES="$(SYN_SYN_DEFINES)"

# the SipHash engine is laid out as its four runs of rounds, one alias for each instance
SYN_SIP_PNR_INSTANCES := u_shared_first u_shared_second u_flow_branch u_mac_branch
SYN_SIP_PNR_UNITS     := shm_syn_sip_first shm_syn_sip_second shm_syn_sip_flow shm_syn_sip_mac
SYN_SIP_PNR_NAMED     :=

# the configuration unit is laid out as its six parts, the two commit halves under aliases
SYN_CFG_PNR_INSTANCES := u_slave u_regs u_ctrl u_count u_bank_low u_bank_high
SYN_CFG_PNR_UNITS     := shm_axil_slave shm_syn_cfg_regs shm_syn_cfg_ctrl shm_syn_cfg_count \
                         shm_syn_cfg_bank_low shm_syn_cfg_bank_high
SYN_CFG_PNR_NAMED     := u_regs.o_write_commit u_bank_low.i_stage u_bank_high.i_stage u_ctrl.o_apply_ok \
                         u_bank_low.i_apply_ok u_bank_high.i_apply_ok

# the flow table is laid out as its pipe, its commit stage, one sub-table and one ram, because
# the four sub-tables and their rams are identical instances
SYN_FLOW_PNR_INSTANCES := u_pipe u_commit $(foreach t,0 1 2 3,g_subtable[$(t)].u_table) \
                          $(foreach t,0 1 2 3,g_subtable[$(t)].u_ram)
SYN_FLOW_PNR_ALIASES   := shm_syn_flow_pipe shm_syn_flow_commit $(foreach t,0 1 2 3,shm_syn_flow_table) \
                          $(foreach t,0 1 2 3,shm_syn_flow_ram)
SYN_FLOW_PNR_UNITS     := shm_syn_flow_commit shm_syn_flow_table shm_syn_flow_pipe shm_syn_flow_ram
SYN_FLOW_PNR_NAMED     :=

SYN_PNR_UNITS     := shm_syn_decide shm_syn_age shm_evt shm_syn_class $(SYN_SIP_PNR_UNITS) \
                     $(SYN_CFG_PNR_UNITS) $(SYN_FLOW_PNR_UNITS)
SYN_PNR_OUT       := $(abspath $(BUILD))/syn_pnr
SYN_PNR_INSTANCES := u_class u_sip u_flow u_evt u_age u_cfg
SYN_PNR_NAMED     :=
SYN_PNR_LIST       = $(or $(UNIT),$(SYN_PNR_UNITS))

.PHONY: syn-synth syn-pnr syn-pnr-check syn-pnr-cells syn-pnr-paths syn-pnr-paths-sip syn-pnr-paths-cfg syn-pnr-paths-flow

syn-synth:
	rm -rf $(SYN_SYN_OUT)
	$(call syn_libs,$(SYN_SYN_OUT)/lib,$(SYN_SYN_MACROS))
	$(SYN_SYN_ENV) yosys -q -l $(SYN_SYN_OUT)/yosys.log -c syn/synth.tcl
	set -o pipefail; $(SYN_SYN_ENV) sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_SYN_OUT)/sta.log
	@grep -q '^PASS:' $(SYN_SYN_OUT)/sta.log

syn-pnr:
	$(call pnr_run,syn,$(SYN_PNR_OUT),$(SYN_PNR_LIST))
	$(MAKE) --no-print-directory syn-pnr-check

syn-pnr-check:
	python3 syn/pnr_check.py $(SYN_PNR_OUT) $(SYN_PNR_LIST)

# The counts get a folder of their own, because the flow writes the constraints with their budgets
# at synthesis, and a layout that reused such a synthesis would miss a later change of the budgets.
# The whole block is counted only when no unit is named.
syn-pnr-cells:
	$(call pnr_cells,syn,$(SYN_PNR_OUT)/cells,$(if $(UNIT),,shm_syn_top),$(SYN_PNR_LIST))

syn-pnr-paths:
	$(call pnr_paths,syn,$(SYN_PNR_OUT)/paths,shm_syn_top,$(SYN_PNR_NAMED),$(SYN_PNR_INSTANCES))

syn-pnr-paths-sip:
	$(call pnr_paths,syn,$(SYN_PNR_OUT)/paths_sip,shm_syn_sip,$(SYN_SIP_PNR_NAMED),$(SYN_SIP_PNR_INSTANCES),$(SYN_SIP_PNR_UNITS))

# The ports of the configuration unit keep the budgets that the whole unit has, and its parts
# share what is left. A stale folder would hold a synthesis from older RTL.
syn-pnr-paths-cfg:
	rm -rf $(SYN_PNR_OUT)/paths_cfg
	$(call pnr_paths,syn,$(SYN_PNR_OUT)/paths_cfg,shm_syn_cfg,$(SYN_CFG_PNR_NAMED),$(SYN_CFG_PNR_INSTANCES),$(SYN_CFG_PNR_UNITS),syn/shm_syn_cfg,10)

# the ram wrapper is a unit here but falls below the usual size threshold
syn-pnr-paths-flow:
	rm -rf $(SYN_PNR_OUT)/paths_flow
	$(call pnr_paths,syn,$(SYN_PNR_OUT)/paths_flow,shm_syn_flow,$(SYN_FLOW_PNR_NAMED),$(SYN_FLOW_PNR_INSTANCES),$(SYN_FLOW_PNR_ALIASES),,1000)
