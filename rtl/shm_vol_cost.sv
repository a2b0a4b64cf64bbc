module shm_vol_cost
  import shm_vol_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [          7:6] i_stage_valid,
    input  logic      [    LEN_W-1:0] i_s6_len,
    /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only part of the profile
    input  profiles_t                 i_s6_profiles,
    input  logic      [TIME_BITS-1:0] i_s7_now,
    input  profiles_t                 i_s7_profiles,
    /* verilator lint_on UNUSEDSIGNAL */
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

  logic   [PROFILES-1:0][COST_W-1:0] s7_cost_nxt;
  logic   [PROFILES-1:0][COST_W-1:0] s7_cost_r;
  logic   [   TAT_W-1:0]             s7_now72;
  costs_t                            s8_cost_nxt;
  costs_t                            s8_cost_r;

  assign s7_now72 = {i_s7_now, TAT_FRAC'(0)};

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
    assign product = i_s6_len * i_s6_profiles[p].rate_mant;
    assign wide = WIDE_W'(product) << i_s6_profiles[p].rate_exp;
    assign s7_cost_nxt[p] = wide[WIDE_W-1:DROP_W];

    // s7 limit in carry-save form
    // the +1 of the negated cost takes the free low carry bit, so the stage keeps one carry chain
    assign span = {i_s7_profiles[p].tolerance_ns, TAT_FRAC'(0)};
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
    if (i_stage_valid[6]) begin
      s7_cost_r <= s7_cost_nxt;
    end
    if (i_stage_valid[7]) begin
      s8_cost_r <= s8_cost_nxt;
    end
  end

  assign o_s8_cost = s8_cost_r;

`ifndef SYNTHESIS
  // straight-line figures, the cost from the s6 item and the rest from the s7 item
  logic   [PROFILES-1:0][COST_W-1:0] ref_s6;
  logic   [PROFILES-1:0][COST_W-1:0] ref_s7_r;
  costs_t                            ref_s7;
  costs_t                            ref_s8_r;
  logic   [   TAT_W-1:0]             s8_now72;

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      logic [63:0] shifted;
      shifted   = (64'(i_s6_len) * 64'(i_s6_profiles[p].rate_mant)) << i_s6_profiles[p].rate_exp;
      ref_s6[p] = COST_W'(shifted >> DROP_W);
    end
  end

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      ref_s7[p].cost = ref_s7_r[p];
      ref_s7[p].fits = (64'(ref_s7_r[p]) <= {24'h0, i_s7_profiles[p].tolerance_ns, 8'h0});
      ref_s7[p].now_plus_cost = {i_s7_now, 8'h0} + TAT_W'(ref_s7_r[p]);
      ref_s7[p].limit = {i_s7_now, 8'h0} + TAT_W'({i_s7_profiles[p].tolerance_ns, 8'h0}) -
          TAT_W'(ref_s7_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stage_valid[6]) begin
      ref_s7_r <= ref_s6;
    end
    if (i_stage_valid[7]) begin
      ref_s8_r <= ref_s7;
    end
  end

  // the figures of every profile share one now
  assign s8_now72 = o_s8_cost[0].now_plus_cost - TAT_W'(o_s8_cost[0].cost);

  for (genvar p = 0; p < PROFILES; p++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_stage_valid[7]
    ) |-> o_s8_cost[p] == ref_s8_r[p])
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
