module shm_syn_sip_rounds
  import shm_syn_pkg::*;
#(
    parameter int FIRST_ROUND = 1,
    parameter int LAST_ROUND = SHARED_ROUNDS,
    parameter int MSG_WORDS = FLOW_WORDS,
    localparam int FIRST_PLACE = (FIRST_ROUND - 1) / 2,
    localparam int ABSORB_ROUNDS = (LAST_ROUND < 2 * MSG_WORDS) ? LAST_ROUND : 2 * MSG_WORDS,
    localparam int WORDS = ABSORB_ROUNDS / 2 - FIRST_PLACE,
    localparam bit FINAL = (LAST_ROUND == 2 * MSG_WORDS + 4),
    localparam int RESULT_W = FINAL ? HASH_W : $bits(sip_lanes_t)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  logic       [   WORDS-1:0][HASH_W-1:0] i_words,
    input  sip_lanes_t                            i_lanes,
    output logic                                  o_valid,
    output logic       [RESULT_W-1:0]             o_result
);

  localparam int RESULT_STAGE = STAGE_ROUND0 + LAST_ROUND;
  localparam int FIRST_CARRY = STAGE_ROUND0 + 1;
  localparam int LAST_REG = FINAL ? LAST_ROUND - 1 : LAST_ROUND;
  localparam logic [HASH_W-1:0] FINAL_XOR = 64'hff;

  // initial state constants of the siphash paper, "somepseudorandomlygeneratedbytes"
  localparam sip_lanes_t INIT_LANES = {
    64'h7465646279746573, 64'h6c7967656e657261, 64'h646f72616e646f6d, 64'h736f6d6570736575
  };

  if (FIRST_ROUND % 2 != 1 || ABSORB_ROUNDS % 2 != 0 || WORDS < 1) begin : g_run_check
    $error("a run must start on the first round of a word and absorb at least one whole word");
  end

  function automatic logic [HASH_W-1:0] rotl(logic [HASH_W-1:0] value, int amount);
    return (value << amount) | (value >> (HASH_W - amount));
  endfunction

  function automatic sip_lanes_t sip_round(sip_lanes_t v_in);
    sip_lanes_t v;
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

  // round r of a message of the given number of words: word k enters v3 before round 2k+1
  // and v0 after round 2k+2, and finalization starts after the last word
  function automatic sip_lanes_t sip_stage(sip_lanes_t v_in, logic [HASH_W-1:0] word, int round,
                                           int words);
    sip_lanes_t v;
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

  logic [RESULT_STAGE:STAGE_ROUND0] valid;
  logic [ RESULT_STAGE:FIRST_CARRY] valid_r;

  // valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid[RESULT_STAGE-1:STAGE_ROUND0];
    end
  end

  assign valid = {valid_r, i_valid};

  // message words, each carried to the stage of its second round
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    localparam int LAST = STAGE_ROUND0 + 2 * (FIRST_PLACE + w) + 1;

    logic [LAST:STAGE_ROUND0][HASH_W-1:0] at_stage;
    logic [ LAST:FIRST_CARRY][HASH_W-1:0] carry_r;

    assign at_stage = {carry_r, i_words[w]};

    for (genvar s = FIRST_CARRY; s <= LAST; s++) begin : g_carry
      always_ff @(posedge i_clk) begin
        if (valid[s-1]) begin
          carry_r[s] <= at_stage[s-1];
        end
      end
    end
  end

  // rounds
  sip_lanes_t [LAST_REG:FIRST_ROUND-1] state;
  sip_lanes_t [  LAST_REG:FIRST_ROUND] state_r;

  if (FIRST_ROUND == 1) begin : g_init
    assign state[0] = i_lanes ^ INIT_LANES;
  end else begin : g_continue
    assign state[FIRST_ROUND-1] = i_lanes;
  end

  for (genvar r = FIRST_ROUND; r <= LAST_REG; r++) begin : g_round
    localparam int STAGE = STAGE_ROUND0 + r - 1;
    localparam int WORD = (r - 1) / 2 - FIRST_PLACE;

    logic [HASH_W-1:0] word;

    if (r <= ABSORB_ROUNDS) begin : g_absorb
      assign word = g_word[WORD].at_stage[STAGE];
    end else begin : g_finalize
      assign word = '0;
    end

    always_ff @(posedge i_clk) begin
      if (valid[STAGE]) begin
        state_r[r] <= sip_stage(state[r-1], word, r, MSG_WORDS);
      end
    end

    assign state[r] = state_r[r];
  end

  // result
  if (FINAL) begin : g_hash
    sip_lanes_t              last;
    logic       [HASH_W-1:0] hash_r;

    assign last = sip_stage(state[LAST_REG], '0, LAST_ROUND, MSG_WORDS);

    always_ff @(posedge i_clk) begin
      if (valid[RESULT_STAGE-1]) begin
        hash_r <= last[0] ^ last[1] ^ last[2] ^ last[3];
      end
    end

    assign o_result = hash_r;
  end else begin : g_lanes
    assign o_result = state[LAST_ROUND];
  end

  assign o_valid = valid[RESULT_STAGE];

endmodule
