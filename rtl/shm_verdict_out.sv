module shm_verdict_out #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 64,
    parameter int INFLIGHT_W = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_init_done,
    input  logic [INFLIGHT_W-1:0] i_hdr_inflight,
    output logic                  o_s_axis_desc_tready,
    input  logic                  i_verdict_valid,
    input  logic [     WIDTH-1:0] i_verdict,
    output logic                  o_m_axis_verdict_tvalid,
    input  logic                  i_m_axis_verdict_tready,
    output logic [     WIDTH-1:0] o_m_axis_verdict_tdata
);

  localparam int VCOUNT_W = $clog2(DEPTH + 1);

  logic                hold_r;
  logic                hold_nxt;
  logic                vfifo_push;
  logic                vfifo_pop;
  logic [   WIDTH-1:0] vfifo_head;
  logic                vfifo_empty;
  logic                vfifo_full;
  logic [VCOUNT_W-1:0] vfifo_count;
  logic                verdict_stall;

  // input credit
  // no port takes or offers a transfer while reset is asserted
  assign o_s_axis_desc_tready = i_rst_n && i_init_done && !hold_r &&
      ((32'(vfifo_count) + 32'(i_hdr_inflight)) < DEPTH);

  // verdict fifo
  assign vfifo_push = i_verdict_valid && (!vfifo_empty || !i_m_axis_verdict_tready);
  assign vfifo_pop = !vfifo_empty && i_m_axis_verdict_tready;

  shm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_vfifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (vfifo_push),
      .i_push_data(i_verdict),
      .i_pop      (vfifo_pop),
      .o_head     (vfifo_head),
      .o_empty    (vfifo_empty),
      .o_full     (vfifo_full),
      .o_count    (vfifo_count)
  );

  assign o_m_axis_verdict_tvalid = i_rst_n && (vfifo_empty ? i_verdict_valid : 1'b1);
  assign o_m_axis_verdict_tdata = vfifo_empty ? i_verdict : vfifo_head;

  // hold the input closed after a stall until the fifo drains
  assign verdict_stall = o_m_axis_verdict_tvalid && !i_m_axis_verdict_tready;
  assign hold_nxt = verdict_stall || (hold_r && !vfifo_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); verdict_stable :
  assert property (verdict_stall |=> o_m_axis_verdict_tvalid && $stable(o_m_axis_verdict_tdata));

  vfifo_room :
  assert property (vfifo_push |-> !vfifo_full || vfifo_pop);

  no_accept_before_init :
  assert property (o_s_axis_desc_tready |-> i_init_done);

  // verdicts wait in the fifo only behind a stall, so the hold flag is set
  backlog_holds_input :
  assert property (!vfifo_empty |-> hold_r);
`endif

endmodule
