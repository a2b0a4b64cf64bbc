GLS_OUT     := $(BUILD)/gls
GLS_SYN     := $(GLS_OUT)/synth
GLS_SOURCES := $(shell cat rtl/shm.f) syn/synth.tcl syn/shm.sdc
GLS_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CASE    := sw_interleave_layout
# the live bits of the layout size sit in flops, so the register file macro is not used
GLS_MACROS  := fakeram7_2048x39 fakeram7_256x256

# The platform cell models raise warnings of their own, so warnings do not stop this build. The C++
# is compiled at -O0 because compiling the flat netlist takes far longer than the short run.
GLS_VERILATE := verilator --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	-O3 -CFLAGS -O0 --timescale 1ns/1ps -j 4 --top-module tb_top +incdir+dv/tb

.PHONY: gls

# both checks run even when the first one fails
gls: $(GLS_OUT)/tb/Vtb_top
	@status=0; \
	python3 dv/run_tests.py --cases dv/tests/cases/gls --only $(GLS_CASE) --out $(abspath $(GLS_OUT))/tests \
	  --sim-layout $(abspath $(GLS_OUT))/tb/Vtb_top --jobs 1 || status=1; \
	dv/gls/run_reset.sh $(GLS_SYN)/shm_top.v $(GLS_OUT)/reset || status=1; \
	exit $$status

$(GLS_SYN)/shm_top.v: $(GLS_SOURCES)
	rm -rf $(GLS_SYN)
	$(call syn_libs,$(GLS_SYN)/lib)
	TMPDIR=/tmp SHM_SYN_LIB=$(GLS_SYN)/lib SHM_SYN_OUT=$(GLS_SYN) SHM_SYN_MACROS="$(GLS_MACROS)" \
	  SHM_SYN_DEFINES=SHM_SIZE_LAYOUT yosys -q -l $(GLS_SYN)/yosys.log -c syn/synth.tcl

$(GLS_OUT)/tb/Vtb_top: $(GLS_SYN)/shm_top.v rtl/shm_pkg.sv rtl/models/*.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv \
  dv/tb/tb_block.svh
	@mkdir -p $(dir $@)
	$(GLS_VERILATE) +define+SHM_SIZE_LAYOUT -Mdir $(GLS_OUT)/tb -o Vtb_top rtl/shm_pkg.sv \
	  $(GLS_SYN)/shm_top.v -f rtl/shm_models.f $(wildcard $(GLS_CELLS)/*RVT*.v) $(GLS_CELLS)/empty.v \
	  dv/tb/tb_pkg.sv dv/tb/tb_top.sv > $(GLS_OUT)/tb/build.log 2>&1 || { tail -n 30 $(GLS_OUT)/tb/build.log; exit 1; }
