module shm_verdict_check #(
    parameter int SEQ_W   = 8,
    parameter int LATENCY = 12
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_accept,
    input logic [SEQ_W-1:0] i_accept_seq,
    input logic             i_m_axis_verdict_tvalid,
    input logic             i_m_axis_verdict_tready,
    input logic [SEQ_W-1:0] i_verdict_seq
);

`ifndef SYNTHESIS
  logic             verdict_stall;
  logic [SEQ_W-1:0] expected_seq_r;
  logic [     31:0] cycle_r;
  logic [     31:0] stall_count_r;
  logic [     31:0] accept_cycle   [2**SEQ_W];
  logic [     31:0] accept_stalls  [2**SEQ_W];

  assign verdict_stall = i_m_axis_verdict_tvalid && !i_m_axis_verdict_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_seq_r <= '0;
      cycle_r        <= '0;
      stall_count_r  <= '0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (verdict_stall) begin
        stall_count_r <= stall_count_r + 1;
      end
      if (i_m_axis_verdict_tvalid && i_m_axis_verdict_tready) begin
        expected_seq_r <= expected_seq_r + 1'b1;
      end
    end
    if (i_accept) begin
      accept_cycle[i_accept_seq]  <= cycle_r;
      accept_stalls[i_accept_seq] <= stall_count_r;
    end
  end

  verdict_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_axis_verdict_tvalid |-> i_verdict_seq == expected_seq_r);

  // without a stall since its acceptance a verdict leaves exactly LATENCY cycles later
  fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_axis_verdict_tvalid && i_m_axis_verdict_tready &&
    (accept_stalls[i_verdict_seq] == stall_count_r)
    |-> cycle_r - accept_cycle[i_verdict_seq] == LATENCY);
`endif

endmodule
