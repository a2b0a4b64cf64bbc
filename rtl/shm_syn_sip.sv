module shm_syn_sip
  import shm_syn_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic     [ KEY_W-1:0] i_key,
    input  logic                  i_valid,
    input  logic                  i_mac_valid,
    input  sip_msg_t              i_msg,
    output logic                  o_flow_valid,
    output logic     [HASH_W-1:0] o_flow_hash,
    output logic                  o_mac_valid,
    output logic     [HASH_W-1:0] o_mac
);

  if ($bits(sip_msg_t) / HASH_W != 7 || SHARED_ROUNDS != 8) begin : g_msg_check
    $error("sip_msg_t must hold seven message words, four of them shared");
  end
  if (2 * FLOW_WORDS + 4 != FLOW_ROUNDS || 2 * MAC_WORDS + 4 != MAC_ROUNDS) begin : g_round_check
    $error("round counts disagree with the message lengths");
  end

  localparam int HALF_ROUNDS = SHARED_ROUNDS / 2;

  logic       first_valid;
  sip_lanes_t first_lanes;
  logic       shared_valid;
  sip_lanes_t shared_lanes;

  // shared rounds
  // The shared rounds take two runs to keep each layout unit small. Every run keeps its own valid
  // bits from the first round stage, because its word carries load from there.
  shm_syn_sip_rounds #(
      .FIRST_ROUND(1),
      .LAST_ROUND (HALF_ROUNDS),
      .MSG_WORDS  (FLOW_WORDS)
  ) u_shared_first (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_words ({i_msg.m1, i_msg.m0}),
      .i_lanes ({2{i_key}}),
      .o_valid (first_valid),
      .o_result(first_lanes)
  );

  shm_syn_sip_rounds #(
      .FIRST_ROUND(HALF_ROUNDS + 1),
      .LAST_ROUND (SHARED_ROUNDS),
      .MSG_WORDS  (FLOW_WORDS)
  ) u_shared_second (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_words ({i_msg.m3, i_msg.m2}),
      .i_lanes (first_lanes),
      .o_valid (shared_valid),
      .o_result(shared_lanes)
  );

  // flow branch
  shm_syn_sip_rounds #(
      .FIRST_ROUND(SHARED_ROUNDS + 1),
      .LAST_ROUND (FLOW_ROUNDS),
      .MSG_WORDS  (FLOW_WORDS)
  ) u_flow_branch (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_words (i_msg.m4_flow),
      .i_lanes (shared_lanes),
      .o_valid (o_flow_valid),
      .o_result(o_flow_hash)
  );

  // mac branch
  shm_syn_sip_rounds #(
      .FIRST_ROUND(SHARED_ROUNDS + 1),
      .LAST_ROUND (MAC_ROUNDS),
      .MSG_WORDS  (MAC_WORDS)
  ) u_mac_branch (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_mac_valid),
      .i_words ({i_msg.m5_mac, i_msg.m4_mac}),
      .i_lanes (shared_lanes),
      .o_valid (o_mac_valid),
      .o_result(o_mac)
  );

`ifndef SYNTHESIS
  // the latency checks look back only over cycles out of reset
  localparam int RUN_IN_W = $clog2(MAC_ROUNDS + 1);

  logic [RUN_IN_W-1:0] run_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_in_r <= '0;
    end else if (run_in_r != RUN_IN_W'(MAC_ROUNDS)) begin
      run_in_r <= run_in_r + 1'b1;
    end
  end

  mac_item_needs_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mac_valid |-> i_valid);

  /* verilator lint_off TICKCOUNT */  // the latency is checked over its whole length
  first_half_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_in_r >= RUN_IN_W'(HALF_ROUNDS)) |-> first_valid == $past(
      i_valid, HALF_ROUNDS
  ));

  shared_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_in_r >= RUN_IN_W'(SHARED_ROUNDS)) |-> shared_valid == $past(
      i_valid, SHARED_ROUNDS
  ));

  flow_hash_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_in_r >= RUN_IN_W'(FLOW_ROUNDS)) |-> o_flow_valid == $past(
      i_valid, FLOW_ROUNDS
  ));

  mac_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_in_r == RUN_IN_W'(MAC_ROUNDS)) |-> o_mac_valid == $past(
      i_mac_valid, MAC_ROUNDS
  ));
  /* verilator lint_on TICKCOUNT */

  mac_item_had_flow_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_in_r == RUN_IN_W'(MAC_ROUNDS)) && o_mac_valid |->
    $past(
      o_flow_valid, MAC_ROUNDS - FLOW_ROUNDS
  ));
`endif

endmodule
