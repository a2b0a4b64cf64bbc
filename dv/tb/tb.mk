TB_BUILD := $(or $(BUILD),build)
TB_SOURCES := $(wildcard rtl/*.sv rtl/models/*.sv dv/tb/*.sv) formal/shm_shadow.sv formal/shm_props.sv rtl/shm.f rtl/shm_models.f dv/tb/tb.f

# -CFLAGS comes after verilator's own -Os, so the C++ is built at -O2
TB_CFLAGS ?= -O2
TB_VERILATE := verilator --binary --timing --assert -Wall --x-initial unique -O3 -CFLAGS $(TB_CFLAGS) \
	--timescale 1ns/1ps -j 0 --top-module tb_top \
	-f rtl/shm.f -f rtl/shm_models.f -f dv/tb/tb.f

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
