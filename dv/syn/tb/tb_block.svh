`ifndef TB_BLOCK_SVH
`define TB_BLOCK_SVH

// block under test
`define TB_BLOCK_PKG shm_syn_pkg
`define TB_DUT shm_syn_top

`ifdef SHM_SYN_SIZE_FORMAL
`define TB_PROFILE "formal"
`elsif SHM_SYN_SIZE_LAYOUT
`define TB_PROFILE "layout"
`else
`define TB_PROFILE "full"
`endif

`endif
