module shm_vol_cost
  import shm_vol_pkg::*;
(
    input  logic                      i_clk,
    input  logic      [          7:2] i_stage_valid,
    input  logic      [    LEN_W-1:0] i_s2_len,
    input  logic      [TIME_BITS-1:0] i_s2_now,
    /* verilator lint_off UNUSEDSIGNAL */  // the profile action is applied by the policer
    input  profiles_t                 i_s2_profiles,
    /* verilator lint_on UNUSEDSIGNAL */
    output costs_t                    o_s8_cost
);

  localparam int PRODUCT_W = LEN_W + RATE_MANT_W;
  localparam int SHIFT_MAX = 2 ** RATE_EXP_W - 1;
  localparam int WIDE_W = PRODUCT_W + SHIFT_MAX;
  localparam int DROP_W = RATE_FRAC - TAT_FRAC;
  localparam int SPAN_W = TOLERANCE_W + TAT_FRAC;
  localparam int GAP_W = COST_W + 1;
  localparam int HALF_W = TAT_W / 2;
  localparam int LOW_NOW_W = HALF_W - TAT_FRAC;
  localparam int HIGH_NOW_W = TIME_BITS - LOW_NOW_W;
  localparam int COST_HI_W = COST_W - HALF_W;
  localparam int GAP_HI_W = GAP_W - HALF_W;

  if (WIDE_W - DROP_W != COST_W) begin : g_cost_check
    $error("COST_W does not hold the shifted product");
  end

  if (COST_HI_W <= 0 || GAP_HI_W <= 0) begin : g_half_check
    $error("bucket adds are split at bit %0d", HALF_W);
  end

  // s3 operands
  logic   [     LEN_W-1:0]                  s3_len_r;
  logic   [ TIME_BITS-1:0]                  s3_now_r;
  logic   [  PROFILES-1:0][RATE_MANT_W-1:0] s3_mant_r;
  logic   [  PROFILES-1:0][ RATE_EXP_W-1:0] s3_exp_r;
  logic   [  PROFILES-1:0][TOLERANCE_W-1:0] s3_tol_r;

  // s4 products
  logic   [ TIME_BITS-1:0]                  s4_now_r;
  logic   [  PROFILES-1:0][  PRODUCT_W-1:0] s4_product_nxt;
  logic   [  PROFILES-1:0][  PRODUCT_W-1:0] s4_product_r;
  logic   [  PROFILES-1:0][ RATE_EXP_W-1:0] s4_exp_r;
  logic   [  PROFILES-1:0][TOLERANCE_W-1:0] s4_tol_r;

  // s5 costs
  logic   [ TIME_BITS-1:0]                  s5_now_r;
  logic   [  PROFILES-1:0][     COST_W-1:0] s5_cost_nxt;
  logic   [  PROFILES-1:0][     COST_W-1:0] s5_cost_r;
  logic   [  PROFILES-1:0][TOLERANCE_W-1:0] s5_tol_r;

  // s6 tolerance left after the cost
  logic   [ TIME_BITS-1:0]                  s6_now_r;
  logic   [  PROFILES-1:0][      GAP_W-1:0] s6_gap_nxt;
  logic   [  PROFILES-1:0][      GAP_W-1:0] s6_gap_r;
  logic   [  PROFILES-1:0][     COST_W-1:0] s6_cost_r;
  logic   [  PROFILES-1:0]                  s6_fits_r;

  // s7 low halves
  logic   [HIGH_NOW_W-1:0]                  s7_now_hi_r;
  logic   [  PROFILES-1:0][       HALF_W:0] s7_sum_lo_nxt;
  logic   [  PROFILES-1:0][       HALF_W:0] s7_sum_lo_r;
  logic   [  PROFILES-1:0][       HALF_W:0] s7_limit_lo_nxt;
  logic   [  PROFILES-1:0][       HALF_W:0] s7_limit_lo_r;
  logic   [  PROFILES-1:0][   GAP_HI_W-1:0] s7_gap_hi_r;
  logic   [  PROFILES-1:0][     COST_W-1:0] s7_cost_r;
  logic   [  PROFILES-1:0]                  s7_fits_r;

  // s8 figures
  costs_t                                   s8_cost_nxt;
  costs_t                                   s8_cost_r;

  logic   [    HALF_W-1:0]                  s6_now72_lo;

  assign s6_now72_lo = {s6_now_r[LOW_NOW_W-1:0], TAT_FRAC'(0)};

  for (genvar p = 0; p < PROFILES; p++) begin : g_profile
    /* verilator lint_off UNUSEDSIGNAL */  // fractions below 1/256 ns are dropped
    logic [WIDE_W-1:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SPAN_W-1:0] span;
    logic [HALF_W-1:0] cost_hi;
    logic [HALF_W-1:0] gap_hi;

    // length times mantissa
    assign s4_product_nxt[p] = s3_len_r * s3_mant_r[p];

    // exponent shift, less the fraction bits dropped
    assign wide = WIDE_W'(s4_product_r[p]) << s4_exp_r[p];
    assign s5_cost_nxt[p] = wide[WIDE_W-1:DROP_W];

    // signed room, tolerance minus cost
    assign span = {s5_tol_r[p], TAT_FRAC'(0)};
    assign s6_gap_nxt[p] = GAP_W'(span) - GAP_W'(s5_cost_r[p]);

    // low halves of now plus cost and now plus room
    assign s7_sum_lo_nxt[p] = (HALF_W + 1)'(s6_now72_lo) + (HALF_W + 1)'(s6_cost_r[p][HALF_W-1:0]);
    assign s7_limit_lo_nxt[p] = (HALF_W + 1)'(s6_now72_lo) + (HALF_W + 1)'(s6_gap_r[p][HALF_W-1:0]);

    // high halves with the carries
    assign cost_hi = HALF_W'(s7_cost_r[p][COST_W-1:HALF_W]);
    assign gap_hi = HALF_W'($signed(s7_gap_hi_r[p]));

    always_comb begin
      s8_cost_nxt[p].fits = s7_fits_r[p];
      s8_cost_nxt[p].cost = s7_cost_r[p];
      s8_cost_nxt[p].now_plus_cost = {
        s7_now_hi_r + cost_hi + HALF_W'(s7_sum_lo_r[p][HALF_W]), s7_sum_lo_r[p][HALF_W-1:0]
      };
      s8_cost_nxt[p].limit = {
        s7_now_hi_r + gap_hi + HALF_W'(s7_limit_lo_r[p][HALF_W]), s7_limit_lo_r[p][HALF_W-1:0]
      };
    end
  end

  // stage registers
  always_ff @(posedge i_clk) begin
    if (i_stage_valid[2]) begin
      s3_len_r <= i_s2_len;
      s3_now_r <= i_s2_now;
      for (int p = 0; p < PROFILES; p++) begin
        s3_mant_r[p] <= i_s2_profiles[p].rate_mant;
        s3_exp_r[p]  <= i_s2_profiles[p].rate_exp;
        s3_tol_r[p]  <= i_s2_profiles[p].tolerance_ns;
      end
    end

    if (i_stage_valid[3]) begin
      s4_now_r     <= s3_now_r;
      s4_product_r <= s4_product_nxt;
      s4_exp_r     <= s3_exp_r;
      s4_tol_r     <= s3_tol_r;
    end

    if (i_stage_valid[4]) begin
      s5_now_r  <= s4_now_r;
      s5_cost_r <= s5_cost_nxt;
      s5_tol_r  <= s4_tol_r;
    end

    if (i_stage_valid[5]) begin
      s6_now_r  <= s5_now_r;
      s6_gap_r  <= s6_gap_nxt;
      s6_cost_r <= s5_cost_r;
      for (int p = 0; p < PROFILES; p++) begin
        s6_fits_r[p] <= !s6_gap_nxt[p][GAP_W-1];
      end
    end

    if (i_stage_valid[6]) begin
      s7_now_hi_r   <= s6_now_r[TIME_BITS-1:LOW_NOW_W];
      s7_sum_lo_r   <= s7_sum_lo_nxt;
      s7_limit_lo_r <= s7_limit_lo_nxt;
      s7_cost_r     <= s6_cost_r;
      s7_fits_r     <= s6_fits_r;
      for (int p = 0; p < PROFILES; p++) begin
        s7_gap_hi_r[p] <= s6_gap_r[p][GAP_W-1:HALF_W];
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
    assert property (@(posedge i_clk) $past(
        i_stage_valid[7]
    ) |-> o_s8_cost[p] == $past(
        ref_r[7][p]
    ))
    else $error("profile %0d bucket figures disagree with the straight-line sum", p);

    assert property (@(posedge i_clk) $past(
        i_stage_valid[7]
    ) && o_s8_cost[p].fits |-> (o_s8_cost[p].limit - s8_now72) < (TAT_W'(1) << SPAN_W))
    else $error("profile %0d fits but its limit is beyond now plus tolerance", p);

    assert property (@(posedge i_clk) $past(
        i_stage_valid[7]
    ) |-> (o_s8_cost[p].now_plus_cost - TAT_W'(o_s8_cost[p].cost)) == s8_now72)
    else $error("profile %0d carries another now", p);

    assert property (@(posedge i_clk) $past(
        i_stage_valid[7]
    ) && (o_s8_cost[p].cost == '0) |-> o_s8_cost[p].fits)
    else $error("profile %0d refuses a zero cost", p);
  end
`endif

endmodule
