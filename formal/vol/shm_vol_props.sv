module shm_vol_props
  import shm_vol_pkg::*;
#(
    localparam int CMS_WR_W = CMS_IDX_W + CMS_CELL_W
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    // ports
    input logic                                i_hdr_accept,
    input logic                                i_verdict_valid,
    input logic                                i_verdict_ready,
    input logic        [            SEQ_W-1:0] i_verdict_seq,
    // table writes at s9
    input logic        [         CMS_ROWS-1:0] i_cms_wr_en,
    input logic        [CMS_ROWS*CMS_WR_W-1:0] i_cms_wr,
    input logic                                i_pol_wr_en,
    input logic        [        POL_SET_W-1:0] i_pol_wr_set,
    input logic        [        POL_ROW_W-1:0] i_pol_wr_row,
    // pipeline
    /* verilator lint_off UNUSEDSIGNAL */  // only some item fields are checked
    input item_t                               i_stage        [1:PIPE_LAST],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [   THRESHOLD_BITS-1:0] i_s7_threshold,
    input cms_cell_t   [         CMS_ROWS-1:0] i_s8_cms_value,
    input cms_counts_t                         i_s8_cms_count,
    input logic        [         CMS_ROWS-1:0] i_s8_cms_wr_en,
    input logic        [CMS_ROWS*CMS_WR_W-1:0] i_s8_cms_wr,
    input logic                                i_s8_cross,
    input logic        [                  4:0] i_s8_pol_class,
    input pol_row_t                            i_s8_pol_row,
    input logic                                i_s8_listed,
    input action_e                             i_s10_action,
    input reason_e                             i_s10_reason,
    /* verilator lint_off UNUSEDSIGNAL */  // profile bits above the profile count are never set
    input logic        [        PROFILE_W-1:0] i_s10_profile,
    /* verilator lint_on UNUSEDSIGNAL */
    // time base and configuration
    input logic        [          MS_BITS-1:0] i_ms,
    input logic                                i_sw_take,
    input logic                                i_inject,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind and policer part of a scan op decide
    input item_ctx_t                           i_inject_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                i_bank,
    input logic        [        CFG_BANKS-1:0] i_bank_inflight,
    input cfg_bank_t   [        CFG_BANKS-1:0] i_bank_cfg
);

  cms_cell_t [CMS_ROWS-1:0]                cms_cell;
  pol_row_t                                pol_row;
  logic                                    cms_count_ok;
  logic                                    cms_write_ok;
  logic                                    cms_cross;
  logic                                    s8_live;
  logic                                    s10_live;
  logic      [   SEQ_W-1:0]                sent_seq;
  logic      [         7:0]                owed;
  logic                                    release_late;
  logic                                    release_lag;
  logic                                    bank_flip_busy;
  logic                                    bank_changed;
  logic      [ PIPE_LAST:1]                stage_bank;
  action_e   [PROFILES-1:0]                s10_actions;
  item_t                                   s7_item;
  item_t                                   s8_item;
  /* verilator lint_off UNUSEDSIGNAL */  // the verdict checks read the class of the s10 item only
  item_t                                   s10_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    s8_hdr;
  logic                                    s10_hdr;
  logic                                    scan_short;
  logic      [ PIPE_LAST:1]                stage_bank_ok;

  // s9 writes and s8 decisions of the sketch, each an index above a cell per row
  logic      [CMS_ROWS-1:0][ CMS_WR_W-1:0] cms_wr;
  logic      [CMS_ROWS-1:0][ CMS_WR_W-1:0] cms_s8_wr;
  logic      [CMS_ROWS-1:0][CMS_IDX_W-1:0] cms_wr_index;
  cms_cell_t [CMS_ROWS-1:0]                cms_wr_cell;
  cms_cell_t [CMS_ROWS-1:0]                cms_s8_cell;

  assign cms_wr = i_cms_wr;
  assign cms_s8_wr = i_s8_cms_wr;

  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      cms_wr_index[r] = cms_wr[r][CMS_WR_W-1-:CMS_IDX_W];
      cms_wr_cell[r]  = cms_cell_t'(cms_wr[r][CMS_CELL_W-1:0]);
      cms_s8_cell[r]  = cms_cell_t'(cms_s8_wr[r][CMS_CELL_W-1:0]);
    end
    for (int k = 1; k <= PIPE_LAST; k++) begin
      stage_bank_ok[k] = !i_stage[k].valid || (i_stage[k].ctx.bank == stage_bank[k]);
    end
  end

  assign s7_item = i_stage[7];
  assign s8_item = i_stage[8];
  assign s10_item = i_stage[10];
  assign scan_short = i_inject && (i_inject_ctx.kind == ITEM_SCAN) && !i_inject_ctx.scan_pol;
  assign s8_hdr = s8_item.valid && (s8_item.ctx.kind == ITEM_HDR);
  assign s10_hdr = s10_item.valid && (s10_item.ctx.kind == ITEM_HDR);

  shm_vol_shadow u_shadow (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hdr_accept    (i_hdr_accept),
      .i_verdict_valid (i_verdict_valid),
      .i_verdict_ready (i_verdict_ready),
      .i_cms_wr_en     (i_cms_wr_en),
      .i_cms_wr_index  (cms_wr_index),
      .i_cms_wr_cell   (cms_wr_cell),
      .i_pol_wr_en     (i_pol_wr_en),
      .i_pol_wr_set    (i_pol_wr_set),
      .i_pol_wr_row    (pol_row_t'(i_pol_wr_row)),
      .i_s7            (s7_item),
      .i_s8            (s8_item),
      .i_s7_threshold  (i_s7_threshold),
      .i_s8_listed     (i_s8_listed),
      .i_s8_cms_value  (i_s8_cms_value),
      .i_s8_cms_count  (i_s8_cms_count),
      .i_s8_cms_wr_en  (i_s8_cms_wr_en),
      .i_s8_cms_wr_cell(cms_s8_cell),
      .i_ms            (i_ms),
      .i_scan_interval (i_bank_cfg[i_bank].scan_interval),
      .i_sw_take       (i_sw_take),
      .i_scan_short    (scan_short),
      .i_warm          (1'b0),
      .i_bank          (i_bank),
      .i_bank_inflight (i_bank_inflight),
      .i_bank_cfg      (i_bank_cfg),
      .o_cms_cell      (cms_cell),
      .o_pol_row       (pol_row),
      .o_cms_count_ok  (cms_count_ok),
      .o_cms_write_ok  (cms_write_ok),
      .o_cms_cross     (cms_cross),
      .o_s8_live       (s8_live),
      .o_s10_live      (s10_live),
      .o_sent_seq      (sent_seq),
      .o_owed          (owed),
      .o_release_late  (release_late),
      .o_release_lag   (release_lag),
      .o_bank_flip_busy(bank_flip_busy),
      .o_bank_changed  (bank_changed),
      .o_stage_bank    (stage_bank),
      .o_s10_actions   (s10_actions)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the overflow stamp holds no key
  function automatic logic keys_unique(pol_row_t row);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int a = 0; a < POL_WAYS; a++) begin
      for (int b = a + 1; b < POL_WAYS; b++) begin
        unique_keys &= !(row.way[a].valid && row.way[b].valid && (row.way[a].key == row.way[b].key));
      end
    end
    return unique_keys;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // forwarded state
  p_cms_cells :
  assert property (s8_item.valid && s8_item.cms_read |-> i_s8_cms_value == cms_cell);
  p_cms_count :
  assert property (cms_count_ok);
  p_cms_write :
  assert property (cms_write_ok);
  p_cms_cross :
  assert property (i_s8_cross == cms_cross);
  p_pol_row :
  assert property (|i_s8_pol_class |-> i_s8_pol_row == pol_row);
  p_skip_listed :
  assert property (s8_hdr && !s8_item.cms_read |-> i_s8_listed);

  // verdict order
  p_verdict_seq :
  assert property (i_verdict_valid |-> i_verdict_seq == sent_seq);
  p_verdict_header :
  assert property (i_verdict_valid |-> owed != '0);

  // policer keys
  p_keys_unique :
  assert property (i_pol_wr_en |-> keys_unique(pol_row_t'(i_pol_wr_row)));

  // expiry and release
  p_listed_live :
  assert property (i_s8_listed |-> s8_live);
  p_live_listed :
  assert property (s8_live |-> i_s8_listed);
  p_verdict_policed :
  assert property (s10_hdr && (i_s10_reason inside {RSN_CONFORM, RSN_EXCEED}) |-> s10_live);
  p_release_bound :
  assert property (!release_late);
  p_release_lag :
  assert property (!release_lag);

  // commit
  p_flip_idle :
  assert property (!bank_flip_busy);
  p_bank_held :
  assert property (!bank_changed);
  p_item_bank :
  assert property (&stage_bank_ok);
  p_action_bank :
  assert property (s10_hdr && (i_s10_action != ACT_PASS)
                   |-> i_s10_action == s10_actions[i_s10_profile[PROFILE_SEL_W-1:0]]);

endmodule

bind shm_vol_top shm_vol_props u_vol_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hdr_accept(hdr_accept),
    .i_verdict_valid(o_m_axis_verdict_tvalid),
    .i_verdict_ready(i_m_axis_verdict_tready),
    .i_verdict_seq(o_m_axis_verdict_tdata[VERDICT_W-1-:SEQ_W]),
    .i_cms_wr_en(u_cms.wr_en_r[0]),
    .i_cms_wr(u_cms.wr_r[0]),
    .i_pol_wr_en(u_pol.u_ram.i_wr_en),
    .i_pol_wr_set(u_pol.u_ram.i_wr_addr),
    .i_pol_wr_row(u_pol.u_ram.i_wr_data),
    .i_stage(stage),
    .i_s7_threshold(bank_cfg[stage[7].ctx.bank].threshold),
    .i_s8_cms_value(u_cms.value),
    .i_s8_cms_count(u_cms.count),
    .i_s8_cms_wr_en(u_cms.wr_en_nxt),
    .i_s8_cms_wr(u_cms.wr_nxt),
    .i_s8_cross(s8_cross),
    .i_s8_pol_class({
      u_pol.u_decide.is_hdr,
      u_pol.u_decide.is_scan,
      u_pol.u_decide.is_sw_insert,
      u_pol.u_decide.is_sw_delete,
      u_pol.u_decide.is_sw_read
    }),
    .i_s8_pol_row(u_pol.u_decide.row),
    .i_s8_listed(s8_listed),
    .i_s10_action(verdict_s10.action),
    .i_s10_reason(verdict_s10.reason),
    .i_s10_profile(outcome_s10_r.profile),
    .i_ms(ms_now),
    .i_sw_take(sw_take),
    .i_inject(inject),
    .i_inject_ctx(age_ctx),
    .i_bank(active_bank),
    .i_bank_inflight(bank_inflight),
    .i_bank_cfg(bank_cfg)
);
