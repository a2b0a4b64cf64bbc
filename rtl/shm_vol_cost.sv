module shm_vol_cost
  import shm_vol_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [          7:2] i_stage_valid,
    input  logic      [    LEN_W-1:0] i_s2_len,
    input  logic      [TIME_BITS-1:0] i_s2_now,
    input  profiles_t                 i_s2_profiles,
    output costs_t                    o_s8_cost
);

  localparam int PRODUCT_W = LEN_W + RATE_MANT_W;
  localparam int SHIFT_MAX = 2 ** RATE_EXP_W - 1;
  localparam int WIDE_W = PRODUCT_W + SHIFT_MAX;
  localparam int DROP_W = RATE_FRAC - TAT_FRAC;
  localparam int SPAN_W = TOLERANCE_W + TAT_FRAC;

  if (WIDE_W - DROP_W != COST_W) begin : g_cost_check
    $error("COST_W does not hold the shifted product");
  end

  // s3 to s6 operands, carried unchanged
  logic      [          6:3][      LEN_W-1:0] len_r;
  logic      [          6:3][  TIME_BITS-1:0] now_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the profile action is applied by the policer
  profiles_t [          6:3]                  profiles_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // s7 costs
  logic      [TIME_BITS-1:0]                  s7_now_r;
  logic      [ PROFILES-1:0][     COST_W-1:0] s7_cost_nxt;
  logic      [ PROFILES-1:0][     COST_W-1:0] s7_cost_r;
  logic      [ PROFILES-1:0][TOLERANCE_W-1:0] s7_tol_r;
  logic      [    TAT_W-1:0]                  s7_now72;

  // s8 figures
  costs_t                                     s8_cost_nxt;
  costs_t                                     s8_cost_r;

  assign s7_now72 = {s7_now_r, TAT_FRAC'(0)};

  for (genvar p = 0; p < PROFILES; p++) begin : g_profile
    logic [PRODUCT_W-1:0] product;
    /* verilator lint_off UNUSEDSIGNAL */  // fractions below 1/256 ns are dropped
    logic [   WIDE_W-1:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [   SPAN_W-1:0] span;
    logic [    TAT_W-1:0] span_ext;
    logic [    TAT_W-1:0] cost_neg;
    logic [    TAT_W-1:0] save_sum;
    logic [    TAT_W-1:0] save_carry;

    // s6 length times rate, less the fraction bits dropped
    assign product = len_r[6] * profiles_r[6][p].rate_mant;
    assign wide = WIDE_W'(product) << profiles_r[6][p].rate_exp;
    assign s7_cost_nxt[p] = wide[WIDE_W-1:DROP_W];

    // s7 limit in carry-save form
    // the +1 of the negated cost takes the free low carry bit, so the stage keeps one carry chain
    assign span = {s7_tol_r[p], TAT_FRAC'(0)};
    assign span_ext = TAT_W'(span);
    assign cost_neg = ~TAT_W'(s7_cost_r[p]);
    assign save_sum = s7_now72 ^ span_ext ^ cost_neg;
    assign save_carry = {
      (s7_now72[TAT_W-2:0] & span_ext[TAT_W-2:0]) |
      (s7_now72[TAT_W-2:0] & cost_neg[TAT_W-2:0]) |
      (span_ext[TAT_W-2:0] & cost_neg[TAT_W-2:0]),
      1'b1
    };

    always_comb begin
      s8_cost_nxt[p].fits = (s7_cost_r[p] <= COST_W'(span));
      s8_cost_nxt[p].cost = s7_cost_r[p];
      s8_cost_nxt[p].limit = save_sum + save_carry;
      s8_cost_nxt[p].now_plus_cost = s7_now72 + TAT_W'(s7_cost_r[p]);
    end
  end

  // stage registers
  always_ff @(posedge i_clk) begin
    if (i_stage_valid[2]) begin
      len_r[3]      <= i_s2_len;
      now_r[3]      <= i_s2_now;
      profiles_r[3] <= i_s2_profiles;
    end

    for (int k = 3; k < 6; k++) begin
      if (i_stage_valid[k]) begin
        len_r[k+1]      <= len_r[k];
        now_r[k+1]      <= now_r[k];
        profiles_r[k+1] <= profiles_r[k];
      end
    end

    if (i_stage_valid[6]) begin
      s7_now_r  <= now_r[6];
      s7_cost_r <= s7_cost_nxt;
      for (int p = 0; p < PROFILES; p++) begin
        s7_tol_r[p] <= profiles_r[6][p].tolerance_ns;
      end
    end

    if (i_stage_valid[7]) begin
      s8_cost_r <= s8_cost_nxt;
    end
  end

  assign o_s8_cost = s8_cost_r;

`ifndef SYNTHESIS
  // straight-line figures of the s2 item, delayed with the same enables
  costs_t             ref_s2;
  costs_t [      7:3] ref_r;
  logic   [TAT_W-1:0] s8_now72;

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      logic [63:0] shifted;
      shifted = (64'(i_s2_len) * 64'(i_s2_profiles[p].rate_mant)) << i_s2_profiles[p].rate_exp;
      ref_s2[p].cost = COST_W'(shifted >> DROP_W);
      ref_s2[p].fits = (64'(ref_s2[p].cost) <= {24'h0, i_s2_profiles[p].tolerance_ns, 8'h0});
      ref_s2[p].now_plus_cost = {i_s2_now, 8'h0} + TAT_W'(ref_s2[p].cost);
      ref_s2[p].limit = {i_s2_now, 8'h0} + TAT_W'({i_s2_profiles[p].tolerance_ns, 8'h0}) -
          TAT_W'(ref_s2[p].cost);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stage_valid[2]) begin
      ref_r[3] <= ref_s2;
    end
    for (int k = 3; k < 7; k++) begin
      if (i_stage_valid[k]) begin
        ref_r[k+1] <= ref_r[k];
      end
    end
  end

  // the figures of every profile share one now
  assign s8_now72 = o_s8_cost[0].now_plus_cost - TAT_W'(o_s8_cost[0].cost);

  for (genvar p = 0; p < PROFILES; p++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_stage_valid[7]
    ) |-> o_s8_cost[p] == $past(
        ref_r[7][p]
    ))
    else $error("profile %0d bucket figures disagree with the straight-line sum", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_stage_valid[7]
    ) && o_s8_cost[p].fits |-> (o_s8_cost[p].limit - s8_now72) < (TAT_W'(1) << SPAN_W))
    else $error("profile %0d fits but its limit is beyond now plus tolerance", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_stage_valid[7]
    ) |-> (o_s8_cost[p].now_plus_cost - TAT_W'(o_s8_cost[p].cost)) == s8_now72)
    else $error("profile %0d carries another now", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_stage_valid[7]
    ) && (o_s8_cost[p].cost == '0) |-> o_s8_cost[p].fits)
    else $error("profile %0d refuses a zero cost", p);
  end
`endif

endmodule
