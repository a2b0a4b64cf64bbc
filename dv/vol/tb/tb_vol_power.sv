module tb_vol_power
  import shm_vol_pkg::*;
#(
    localparam int QUIET_CYCLES = PIPE_LAST + 1
) (
    input logic  i_clk,
    input logic  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the valid bit and the kind decide
    input item_t i_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  i_s4_listed,
    input logic  i_op_busy,
    input logic  i_sketch_read
);
  logic [QUIET_CYCLES-1:0] busy_history;
  logic                    op_quiet;
  logic                    skip_due;

  // software op history
  // an op clears its busy flag before its item leaves the pipeline, so the op register counts as
  // quiet only after a full pipeline length without busy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_history <= '1;
    end else begin
      busy_history <= {busy_history[QUIET_CYCLES-2:0], i_op_busy};
    end
  end

  assign op_quiet = !i_op_busy && (busy_history == '0);
  assign skip_due = i_s4.valid && (i_s4.ctx.kind == ITEM_HDR) && i_s4_listed && op_quiet;

  // listed headers make no sketch access
  listed_header_reads_no_sketch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_due |-> ##2 !i_sketch_read);
endmodule

bind shm_vol_top tb_vol_power u_power (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_s4         (stage[4]),
    .i_s4_listed  (s4_listed),
    .i_op_busy    (u_cfg.op_busy_r),
    .i_sketch_read(u_cms.access)
);
