module tb_stream #(
    parameter int LATENCY = 14,
    parameter int SEQ_W   = 10
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_desc_valid,
    input logic             i_desc_ready,
    input logic             i_verdict_valid,
    input logic             i_verdict_ready,
    input logic [SEQ_W-1:0] i_verdict_seq
);
  logic [LATENCY-1:0] accept_history;
  logic [  SEQ_W-1:0] verdict_seq;
  logic               verdict_clean;
  logic               input_opened;
  logic               desc_accept;
  logic               verdict_take;

  assign desc_accept  = i_desc_valid && i_desc_ready;
  assign verdict_take = i_verdict_valid && i_verdict_ready;

  // stream history, from the last reset on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_history <= '0;
      verdict_seq <= '0;
      verdict_clean <= 1'b1;
      input_opened <= 1'b0;
    end else begin
      accept_history <= {accept_history[LATENCY-2:0], desc_accept};
      if (verdict_take) verdict_seq <= verdict_seq + 1'b1;
      if (i_verdict_valid && !i_verdict_ready) verdict_clean <= 1'b0;
      if (i_desc_ready) input_opened <= 1'b1;
    end
  end

  verdict_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      verdict_take |-> i_verdict_seq == verdict_seq);

  // until the verdict stream first stalls, every verdict comes out exactly at the latency
  verdict_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      verdict_clean |-> i_verdict_valid == accept_history[LATENCY-1]);

  input_never_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      input_opened && verdict_clean |-> i_desc_ready);
endmodule
