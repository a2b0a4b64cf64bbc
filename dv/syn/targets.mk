.PHONY: syn-targets

# about 17 minutes of processor time for the six traces, so outside CI
syn-targets: $(SYN_BUILD)/syn_tb/Vtb_top
	python3 dv/syn/targets.py --sim $(abspath $(SYN_BUILD))/syn_tb/Vtb_top \
	  --out $(abspath $(SYN_BUILD))/syn_targets --jobs 3
