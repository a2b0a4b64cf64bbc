TB_BUILD := $(or $(BUILD),build)
TB_CFLAGS ?= -O1
TB_VLT_JOBS ?= 0
VLT_FLAGS ?=

# one C++ file per module and stable names, so that ccache reuses the objects of every module that
# an edit leaves alone. inlining and the DFG pass would spread one edit over the whole top. note that
# a split build draws the random initial values in another order, so one seed gives another start.
VLT_SPLIT := -fno-inline -fno-dfg --output-groups 0 --output-split 5000 --output-split-cfuncs 5000

# compiler cache of every verilator build. it lives in the build folder, so an empty HOME works, and
# a mutant's copy of the tree inherits the folder of the tree that started it.
export OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(TB_BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

# one testbench serves every block, and the block's file list adds its package, its DUT and the
# checkers bound into it. -CFLAGS comes after verilator's own -Os, so the C++ is built at -O1,
# because a scenario takes a few seconds of processor time and a build far longer.
tb_verilate = verilator --binary --timing --assert -Wall --x-initial unique -O3 -CFLAGS $(TB_CFLAGS) \
	--timescale 1ns/1ps -j $(TB_VLT_JOBS) $(VLT_FLAGS) --top-module tb_top $(1)
tb_sources = $(wildcard rtl/*.sv rtl/models/*.sv) rtl/shm_models.f dv/tb/tb_pkg.sv dv/tb/tb_top.sv \
	$(1) $(filter-out +%,$(shell cat $(1))) $(dir $(1))tb_block.svh

TB_VERILATE := $(call tb_verilate,-f rtl/shm.f -f rtl/shm_models.f -f dv/tb/tb.f)
TB_SOURCES := $(call tb_sources,dv/tb/tb.f) rtl/shm.f

.PHONY: tb

tb: $(TB_BUILD)/tb/Vtb_top $(TB_BUILD)/tb_formal/Vtb_top

$(TB_BUILD)/tb/Vtb_top: $(TB_SOURCES)
	@mkdir -p $(dir $@)
	$(TB_VERILATE) -Mdir $(TB_BUILD)/tb -o Vtb_top

$(TB_BUILD)/tb_formal/Vtb_top: $(TB_SOURCES)
	@mkdir -p $(dir $@)
	$(TB_VERILATE) +define+SHM_SIZE_FORMAL -Mdir $(TB_BUILD)/tb_formal -o Vtb_top

$(TB_BUILD)/tb_layout/Vtb_top: $(TB_SOURCES)
	@mkdir -p $(dir $@)
	$(TB_VERILATE) +define+SHM_SIZE_LAYOUT -Mdir $(TB_BUILD)/tb_layout -o Vtb_top
