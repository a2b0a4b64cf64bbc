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

  localparam int LANES = 4;
  localparam int WORDS = $bits(sip_msg_t) / HASH_W;
  localparam int WORD_M4_FLOW = 4;
  localparam int WORD_M4_MAC = 5;
  localparam int WORD_M5_MAC = 6;
  localparam int FLOW_WORDS = 5;
  localparam int MAC_WORDS = 6;
  localparam int SHARED_WORDS = SHARED_ROUNDS / 2;
  localparam int FIRST_CARRY = STAGE_ROUND0 + 1;
  localparam int BRANCHES = 2;
  localparam int BRANCH_FLOW = 0;
  localparam int BRANCH_MAC = 1;
  localparam logic [HASH_W-1:0] FINAL_XOR = 64'hff;

  // initial state constants of the siphash paper, "somepseudorandomlygeneratedbytes"
  localparam logic [HASH_W-1:0] INIT_V0 = 64'h736f6d6570736575;
  localparam logic [HASH_W-1:0] INIT_V1 = 64'h646f72616e646f6d;
  localparam logic [HASH_W-1:0] INIT_V2 = 64'h6c7967656e657261;
  localparam logic [HASH_W-1:0] INIT_V3 = 64'h7465646279746573;

  if (WORDS != 7 || SHARED_WORDS != 4) begin : g_msg_check
    $error("sip_msg_t must hold seven message words, four of them shared");
  end
  if (2 * FLOW_WORDS + 4 != FLOW_ROUNDS || 2 * MAC_WORDS + 4 != MAC_ROUNDS) begin : g_round_check
    $error("round counts disagree with the message lengths");
  end

  typedef logic [LANES-1:0][HASH_W-1:0] lanes_t;

  function automatic logic [HASH_W-1:0] rotl(logic [HASH_W-1:0] value, int amount);
    return (value << amount) | (value >> (HASH_W - amount));
  endfunction

  function automatic lanes_t sip_round(lanes_t v_in);
    lanes_t v;
    v    = v_in;
    v[0] = v[0] + v[1];
    v[1] = rotl(v[1], 13) ^ v[0];
    v[0] = rotl(v[0], 32);
    v[2] = v[2] + v[3];
    v[3] = rotl(v[3], 16) ^ v[2];
    v[0] = v[0] + v[3];
    v[3] = rotl(v[3], 21) ^ v[0];
    v[2] = v[2] + v[1];
    v[1] = rotl(v[1], 17) ^ v[2];
    v[2] = rotl(v[2], 32);
    return v;
  endfunction

  // round r of a branch that absorbs words message words: word k enters v3 before round 2k+1
  // and v0 after round 2k+2, and finalization starts after the last word
  function automatic lanes_t sip_stage(lanes_t v_in, logic [HASH_W-1:0] word, int round, int words);
    lanes_t v;
    v = v_in;
    if (round <= 2 * words && round % 2 == 1) begin
      v[3] = v[3] ^ word;
    end
    if (round == 2 * words + 1) begin
      v[2] = v[2] ^ FINAL_XOR;
    end
    v = sip_round(v);
    if (round <= 2 * words && round % 2 == 0) begin
      v[0] = v[0] ^ word;
    end
    return v;
  endfunction

  // place of a word in its message, so word k is absorbed by rounds 2k+1 and 2k+2
  function automatic int word_place(int word);
    case (word)
      WORD_M4_FLOW, WORD_M4_MAC: return SHARED_WORDS;
      WORD_M5_MAC:               return SHARED_WORDS + 1;
      default:                   return word;
    endcase
  endfunction

  function automatic int word_of_round(int round, int first_word);
    int place;
    place = (round - 1) / 2;
    return (place < SHARED_WORDS) ? place : first_word + place - SHARED_WORDS;
  endfunction

  logic   [                   WORDS-1:0][HASH_W-1:0] msg_words;
  lanes_t                                            init_state;
  logic   [STAGE_FLOW_HASH:STAGE_ROUND0]             flow_valid;
  logic   [      STAGE_MAC:STAGE_ROUND0]             mac_valid;
  logic   [ STAGE_FLOW_HASH:FIRST_CARRY]             flow_valid_r;
  logic   [       STAGE_MAC:FIRST_CARRY]             mac_valid_r;

  assign msg_words = i_msg;
  assign init_state = {
    i_key[127:64] ^ INIT_V3, i_key[63:0] ^ INIT_V2, i_key[127:64] ^ INIT_V1, i_key[63:0] ^ INIT_V0
  };

  // valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flow_valid_r <= '0;
      mac_valid_r  <= '0;
    end else begin
      flow_valid_r <= flow_valid[STAGE_FLOW_HASH-1:STAGE_ROUND0];
      mac_valid_r  <= mac_valid[STAGE_MAC-1:STAGE_ROUND0];
    end
  end

  assign flow_valid = {flow_valid_r, i_valid};
  assign mac_valid  = {mac_valid_r, i_mac_valid};

  // message words, each carried to the stage of its second round
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    localparam int LAST = STAGE_ROUND0 + 2 * word_place(w) + 1;
    localparam bit FOR_MAC = (w == WORD_M4_MAC) || (w == WORD_M5_MAC);

    logic [LAST:STAGE_ROUND0][HASH_W-1:0] at_stage;
    logic [ LAST:FIRST_CARRY][HASH_W-1:0] carry_r;

    assign at_stage = {carry_r, msg_words[w]};

    for (genvar s = FIRST_CARRY; s <= LAST; s++) begin : g_carry
      logic load;
      assign load = FOR_MAC ? mac_valid[s-1] : flow_valid[s-1];

      always_ff @(posedge i_clk) begin
        if (load) begin
          carry_r[s] <= at_stage[s-1];
        end
      end
    end
  end

  // shared rounds
  lanes_t [SHARED_ROUNDS:0] shared_state;
  lanes_t [SHARED_ROUNDS:1] shared_r;

  assign shared_state[0] = init_state;

  for (genvar r = 1; r <= SHARED_ROUNDS; r++) begin : g_shared
    localparam int STAGE = STAGE_ROUND0 + r - 1;
    localparam int WORD = word_of_round(r, 0);

    always_ff @(posedge i_clk) begin
      if (flow_valid[STAGE]) begin
        shared_r[r] <= sip_stage(shared_state[r-1], g_word[WORD].at_stage[STAGE], r, FLOW_WORDS);
      end
    end

    assign shared_state[r] = shared_r[r];
  end

  // flow and mac branches
  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    localparam bit MAC = (b == BRANCH_MAC);
    localparam int ROUNDS = MAC ? MAC_ROUNDS : FLOW_ROUNDS;
    localparam int BRANCH_WORDS = MAC ? MAC_WORDS : FLOW_WORDS;
    localparam int FIRST_WORD = MAC ? WORD_M4_MAC : WORD_M4_FLOW;
    localparam int HASH_STAGE = STAGE_ROUND0 + ROUNDS;

    logic   [ HASH_STAGE:STAGE_ROUND0] valid;
    lanes_t [  ROUNDS-1:SHARED_ROUNDS] state;
    lanes_t [ROUNDS-1:SHARED_ROUNDS+1] state_r;
    lanes_t                            last;
    logic   [              HASH_W-1:0] hash_r;

    if (MAC) begin : g_mac_valid
      assign valid = mac_valid;
    end else begin : g_flow_valid
      assign valid = flow_valid;
    end

    assign state[SHARED_ROUNDS] = shared_state[SHARED_ROUNDS];

    for (genvar r = SHARED_ROUNDS + 1; r <= ROUNDS; r++) begin : g_round
      localparam int STAGE = STAGE_ROUND0 + r - 1;
      localparam int WORD = word_of_round(r, FIRST_WORD);

      logic [HASH_W-1:0] word;

      if (r <= 2 * BRANCH_WORDS) begin : g_absorb
        assign word = g_word[WORD].at_stage[STAGE];
      end else begin : g_finalize
        assign word = '0;
      end

      if (r < ROUNDS) begin : g_reg
        always_ff @(posedge i_clk) begin
          if (valid[STAGE]) begin
            state_r[r] <= sip_stage(state[r-1], word, r, BRANCH_WORDS);
          end
        end

        assign state[r] = state_r[r];
      end else begin : g_last
        assign last = sip_stage(state[r-1], word, r, BRANCH_WORDS);
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid[HASH_STAGE-1]) begin
        hash_r <= last[0] ^ last[1] ^ last[2] ^ last[3];
      end
    end
  end

  // outputs
  assign o_flow_valid = flow_valid[STAGE_FLOW_HASH];
  assign o_flow_hash  = g_branch[BRANCH_FLOW].hash_r;
  assign o_mac_valid  = mac_valid[STAGE_MAC];
  assign o_mac        = g_branch[BRANCH_MAC].hash_r;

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
