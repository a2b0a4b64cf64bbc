SHM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SHM_MACRO_DIR = $(FLOW_HOME)/platforms/asap7
SHM_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64

UNIT ?= shm_sketch
BLOCK ?= shm

# A unit named by an alias is one instance of a module that its parent instantiates more than
# once with different parameters. Reports and budgets go by the alias.
UNIT_MODULE_shm_syn_sip_first  = shm_syn_sip_rounds
UNIT_MODULE_shm_syn_sip_second = shm_syn_sip_rounds
UNIT_MODULE_shm_syn_sip_flow   = shm_syn_sip_rounds
UNIT_MODULE_shm_syn_sip_mac    = shm_syn_sip_rounds
UNIT_PARAMS_shm_syn_sip_first  = FIRST_ROUND 1 LAST_ROUND shm_syn_pkg::SHARED_ROUNDS/2 \
  MSG_WORDS shm_syn_pkg::FLOW_WORDS
UNIT_PARAMS_shm_syn_sip_second = FIRST_ROUND shm_syn_pkg::SHARED_ROUNDS/2+1 \
  LAST_ROUND shm_syn_pkg::SHARED_ROUNDS MSG_WORDS shm_syn_pkg::FLOW_WORDS
UNIT_PARAMS_shm_syn_sip_flow   = FIRST_ROUND shm_syn_pkg::SHARED_ROUNDS+1 \
  LAST_ROUND shm_syn_pkg::FLOW_ROUNDS MSG_WORDS shm_syn_pkg::FLOW_WORDS
UNIT_PARAMS_shm_syn_sip_mac    = FIRST_ROUND shm_syn_pkg::SHARED_ROUNDS+1 \
  LAST_ROUND shm_syn_pkg::MAC_ROUNDS MSG_WORDS shm_syn_pkg::MAC_WORDS
UNIT_MODULE_shm_syn_cfg_bank_low  = shm_bank_commit
UNIT_MODULE_shm_syn_cfg_bank_high = shm_bank_commit
UNIT_PARAMS_shm_syn_cfg_bank_low  = WIDTH shm_syn_pkg::COMMIT_LOW_W RESET shm_syn_pkg::COMMIT_LOW_RESET
UNIT_PARAMS_shm_syn_cfg_bank_high = WIDTH shm_syn_pkg::COMMIT_HIGH_W RESET shm_syn_pkg::COMMIT_HIGH_RESET

# The four sub-table rams of the flow table are identical instances, so one alias stands for all.
UNIT_MODULE_shm_syn_flow_ram = shm_ram_1r1w
UNIT_PARAMS_shm_syn_flow_ram = DEPTH shm_syn_pkg::SETS WIDTH shm_syn_pkg::ROW_W LIVE_IN_FLOPS 1

export PLATFORM = asap7
export DESIGN_NAME = $(or $(UNIT_MODULE_$(UNIT)),$(UNIT))
export DESIGN_NICKNAME = $(UNIT)

# sources of the block
# The scan detector is laid out at its layout size. The meter is laid out at full size, and so is
# the proxy apart from the units that hold its flow table, which do not fit one layout at full size.
SYN_LAYOUT_SIZE_UNITS = shm_syn_flow shm_syn_flow_commit shm_syn_top
SYN_LAYOUT_SIZE_UNITS += shm_syn_flow_table shm_syn_flow_pipe shm_syn_flow_ram

ifeq ($(BLOCK),vol)
SHM_FILE_LIST = rtl/shm_vol.f
SHM_PKG = shm_vol_pkg
else ifeq ($(BLOCK),syn)
SHM_FILE_LIST = rtl/shm_syn.f
SHM_PKG = shm_syn_pkg
ifneq ($(filter $(UNIT),$(SYN_LAYOUT_SIZE_UNITS)),)
export VERILOG_DEFINES = -D SHM_SYN_SIZE_LAYOUT
endif
else
SHM_FILE_LIST = rtl/shm.f
SHM_PKG = shm_pkg
export VERILOG_DEFINES = -D SHM_SIZE_LAYOUT
endif
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(SHM_ROOT)/,$(shell cat $(SHM_ROOT)/$(SHM_FILE_LIST)))
export SDC_FILE = $(SHM_ROOT)/syn/pnr.sdc
export SHM_PNR_BUDGETS = $(SHM_ROOT)/syn/pnr_budgets.tcl
export SHM_BLOCK = $(BLOCK)
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# The event FIFO takes the parameters that its block's top gives it.
ifeq ($(UNIT),shm_evt)
export VERILOG_TOP_PARAMS = WIDTH $(SHM_PKG)::EVENT_W DEPTH $(SHM_PKG)::EFIFO_DEPTH \
  LANES $(SHM_PKG)::RECS_PER_ITEM $(if $(filter syn,$(BLOCK)),USE_RAM 1)
endif
ifneq ($(UNIT_PARAMS_$(UNIT)),)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(UNIT))
endif

# memory macros
export ADDITIONAL_LEFS = $(foreach macro,$(SHM_MACROS),$(SHM_MACRO_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SHM_MACROS),$(SHM_MACRO_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Repair aims 20 ps past zero, so the changes of detailed routing do not undo a repair that
# only just met.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan per unit in um
# The macro units are sized for two rows of macros with a channel beside every macro
# and a band of standard cells between the rows. Their ports stay on the left and
# right edges, away from the macro rows.
DIE_shm_sketch = 300 380
DIE_shm_bl     = 220 240
DIE_shm_evt    = 130 130
DIE_shm_cfg    = 70 70
DIE_shm_hash   = 60 60
DIE_shm_key    = 60 60
DIE_shm_age    = 50 50

DIE_shm_vol_cms  = 340 400
DIE_shm_vol_pol  = 220 240
DIE_shm_vol_cost = 120 120
DIE_shm_vol_cfg  = 90 90
DIE_shm_vol_hash = 60 60
DIE_shm_vol_age  = 60 60
DIE_shm_vol_key  = 50 50

DIE_shm_syn_class  = 130 130
DIE_shm_syn_age    = 60 60
DIE_shm_syn_decide = 40 40

# the SipHash runs fill about a third of their core with the cells of their synthesis
DIE_shm_syn_sip_first  = 80 80
DIE_shm_syn_sip_second = 90 90
DIE_shm_syn_sip_flow   = 100 100
DIE_shm_syn_sip_mac    = 110 110

# the proxy's event FIFO holds its entries in macros and takes its own die
DIE_syn_shm_evt = 160 160

# The proxy's configuration unit is laid out as its six parts. Every part but the slave is sized
# for its pins, at no more than about ten per micron of perimeter, and not for its cells.
DIE_syn_shm_axil_slave    = 40 40
DIE_shm_syn_cfg_regs      = 150 150
DIE_shm_syn_cfg_ctrl      = 270 270
DIE_shm_syn_cfg_count     = 90 90
DIE_shm_syn_cfg_bank_low  = 190 190
DIE_shm_syn_cfg_bank_high = 190 190

# flow table units at the layout size
# The commit stage (9,116 port bits) and the pipe (5,830) take the die that their pins
# need, at about 0.1 um of edge per pin. The ram unit has its four macros in two rows, as the
# other macro units do.
DIE_shm_syn_flow_commit = 240 240
DIE_shm_syn_flow_table  = 85 85
DIE_shm_syn_flow_pipe   = 150 150
DIE_shm_syn_flow_ram    = 120 200

SHM_DIE := $(or $(DIE_$(BLOCK)_$(UNIT)),$(DIE_$(UNIT)))
export DIE_AREA = 0 0 $(SHM_DIE)
export CORE_AREA = 2 2 $(foreach size,$(SHM_DIE),$(shell echo $$(( $(size) - 2 ))))
export PLACE_DENSITY ?= 0.60

# The bank outputs of the meter's configuration unit, the register outputs of the proxy's
# configuration parts and the row ports of a flow sub-table need more hold buffers than the
# default limit. The pass-throughs of the proxy's slave need about four delay cells each, so it
# takes the highest limit that the flow accepts, as many new buffers as it has cells.
SHM_HOLD_HEAVY_UNITS = shm_vol_cfg shm_syn_cfg_regs shm_syn_cfg_ctrl shm_syn_cfg_count \
  shm_syn_cfg_bank_low shm_syn_cfg_bank_high shm_axil_slave shm_syn_flow_table
ifneq ($(filter $(UNIT),$(SHM_HOLD_HEAVY_UNITS)),)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SHM_ROOT)/syn/pnr_cts_repair.tcl
export SHM_HOLD_BUFFER_PERCENT = $(if $(filter $(UNIT),shm_axil_slave),100,50)
endif

ifneq ($(filter $(UNIT),shm_sketch shm_bl shm_vol_cms shm_vol_pol),)
export MACRO_PLACEMENT_TCL = $(SHM_ROOT)/syn/pnr_macros.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
endif

ifeq ($(UNIT),shm_syn_flow_ram)
export MACRO_PLACEMENT_TCL = $(SHM_ROOT)/syn/pnr_macros.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
endif
