/* verilator lint_off DECLFILENAME */  // the cover modules of every meter unit share this file

module shm_vol_cover (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic [shm_vol_pkg::EVT_LOST_W-1:0] i_lost,
    input logic                               i_mode_flip,
    input logic                               i_verdict_stall,
    input logic                               i_hold,
    input logic                               i_desc_valid
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // events, commit and verdict flow
  c_event_loss :
  cover property (i_lost != '0);
  c_commit_mode_flip :
  cover property (i_mode_flip);
  c_verdict_stall :
  cover property (i_verdict_stall);
  c_input_held :
  cover property (i_hold && i_desc_valid);
endmodule

module shm_vol_cover_cfg (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wsalt_pending,
    input logic i_window_end
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // window salt staging
  c_wsalt_staged :
  cover property (i_wsalt_pending && !i_window_end);
  c_wsalt_applied :
  cover property (i_wsalt_pending && i_window_end);
endmodule

module shm_vol_cover_cms
  import shm_vol_pkg::*;
#(
    localparam int HOPS    = 4,
    localparam int WRITE_W = CMS_IDX_W + CMS_CELL_W
) (
    input logic                                                   i_clk,
    input logic                                                   i_rst_n,
    input logic                                                   i_s7_load,
    input logic        [CMS_ROWS-1:0][CMS_IDX_W-1:0]              i_s7_index,
    input logic        [    HOPS-1:0][ CMS_ROWS-1:0]              i_wr_en,
    /* verilator lint_off UNUSEDSIGNAL */  // only the index of each write is compared
    input logic        [    HOPS-1:0][ CMS_ROWS-1:0][WRITE_W-1:0] i_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                   i_s8_read,
    input logic        [CMS_ROWS-1:0]                             i_s8_hop,
    input logic                                                   i_hdr_write,
    input logic                                                   i_sw_read,
    input logic                                                   i_scan,
    input logic        [CMS_ROWS-1:0]                             i_overdue,
    input logic        [CMS_ROWS-1:0]                             i_retire,
    input cms_counts_t                                            i_count,
    input logic        [  INCR_W-1:0]                             i_incr
);
  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};

  // youngest matching write at s7, by row and hop
  logic [HOPS-1:0][CMS_ROWS-1:0] match;
  logic [HOPS-1:0][CMS_ROWS-1:0] wins;
  logic [CMS_ROWS-1:0] saturate;

  always_comb begin
    for (int h = 0; h < HOPS; h++) begin
      for (int r = 0; r < CMS_ROWS; r++) begin
        match[h][r] = i_wr_en[h][r] && (i_wr[h][r][WRITE_W-1:CMS_CELL_W] == i_s7_index[r]);
      end
    end
    for (int r = 0; r < CMS_ROWS; r++) begin
      logic younger;
      younger = 1'b0;
      for (int h = 0; h < HOPS; h++) begin
        wins[h][r] = i_s7_load && match[h][r] && !younger;
        younger |= match[h][r];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      saturate[r] = ({1'b0, i_count[r]} + (COUNT_W + 1)'(i_incr)) > COUNT_MAX;
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // forwarding by row, from the item one ahead at s8 and two to five ahead at s7
  c_cms_row0_ahead1 :
  cover property (i_s8_read && i_s8_hop[0]);
  c_cms_row0_ahead2 :
  cover property (wins[0][0]);
  c_cms_row0_ahead3 :
  cover property (wins[1][0]);
  c_cms_row0_ahead4 :
  cover property (wins[2][0]);
  c_cms_row0_ahead5 :
  cover property (wins[3][0]);
  c_cms_row1_ahead1 :
  cover property (i_s8_read && i_s8_hop[1]);
  c_cms_row1_ahead2 :
  cover property (wins[0][1]);
  c_cms_row1_ahead3 :
  cover property (wins[1][1]);
  c_cms_row1_ahead4 :
  cover property (wins[2][1]);
  c_cms_row1_ahead5 :
  cover property (wins[3][1]);
  c_cms_row2_ahead1 :
  cover property (i_s8_read && i_s8_hop[2]);
  c_cms_row2_ahead2 :
  cover property (wins[0][2]);
  c_cms_row2_ahead3 :
  cover property (wins[1][2]);
  c_cms_row2_ahead4 :
  cover property (wins[2][2]);
  c_cms_row2_ahead5 :
  cover property (wins[3][2]);
  c_cms_row3_ahead1 :
  cover property (i_s8_read && i_s8_hop[3]);
  c_cms_row3_ahead2 :
  cover property (wins[0][3]);
  c_cms_row3_ahead3 :
  cover property (wins[1][3]);
  c_cms_row3_ahead4 :
  cover property (wins[2][3]);
  c_cms_row3_ahead5 :
  cover property (wins[3][3]);

  // counters
  c_cms_saturate :
  cover property (i_hdr_write && (|saturate));
  c_cms_overdue_read :
  cover property (i_hdr_write && (|i_overdue));
  c_cms_overdue_retire :
  cover property (i_scan && (|(i_retire & i_overdue)));
  c_cms_sw_read :
  cover property (i_sw_read);
endmodule

module shm_vol_cover_pol
  import shm_vol_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_s4_from_s10,
    input logic                       i_s4_from_s9,
    input logic                       i_s5_update,
    input logic                       i_s6_update,
    input logic                       i_s7_update,
    input logic                       i_s8_uses_row,
    input logic                       i_s8_forward,
    input logic                       i_insert_ok,
    input logic                       i_key_expired,
    input logic                       i_any_free,
    input logic                       i_try,
    input logic                       i_hdr_refused,
    input logic                       i_gen_current,
    input logic                       i_ovf_new,
    input pol_outcome_e               i_outcome,
    input logic                       i_tat_ahead,
    input logic                       i_refresh,
    input logic                       i_sw_update,
    input logic                       i_sw_delete,
    input logic                       i_sw_read,
    input logic                       i_key_found,
    input logic                       i_scan,
    input logic         [POL_WAY_W:0] i_released
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // carried row updated by the item six to one ahead
  c_pol_ahead6 :
  cover property (i_s4_from_s10);
  c_pol_ahead5 :
  cover property (i_s4_from_s9);
  c_pol_ahead4 :
  cover property (i_s5_update);
  c_pol_ahead3 :
  cover property (i_s6_update);
  c_pol_ahead2 :
  cover property (i_s7_update);
  c_pol_ahead1 :
  cover property (i_s8_uses_row && i_s8_forward);

  // insert way choice
  c_pol_insert_reuse :
  cover property (i_insert_ok && i_key_expired);
  c_pol_insert_free :
  cover property (i_insert_ok && !i_key_expired && i_any_free);
  c_pol_insert_replace :
  cover property (i_insert_ok && !i_key_expired && !i_any_free);
  c_pol_refused_record :
  cover property (i_hdr_refused && i_gen_current && i_ovf_new);
  c_pol_refused_quiet :
  cover property (i_hdr_refused && i_gen_current && !i_ovf_new);
  c_pol_refused_stale :
  cover property (i_try && !i_gen_current);

  // buckets
  c_pol_conform_behind :
  cover property ((i_outcome == POL_CONFORM) && !i_tat_ahead);
  c_pol_conform_ahead :
  cover property ((i_outcome == POL_CONFORM) && i_tat_ahead);
  c_pol_exceed_refresh :
  cover property ((i_outcome == POL_EXCEED) && i_refresh);
  c_pol_exceed_held :
  cover property ((i_outcome == POL_EXCEED) && !i_refresh);

  // software ops
  c_pol_sw_update :
  cover property (i_sw_update);
  c_pol_sw_delete :
  cover property (i_sw_delete && i_key_found);
  c_pol_sw_read :
  cover property (i_sw_read && i_key_found);

  // scan releases
  c_pol_scan_release1 :
  cover property (i_scan && (i_released == 1));
  c_pol_scan_release2 :
  cover property (i_scan && (i_released == 2));
  c_pol_scan_release3 :
  cover property (i_scan && (i_released == 3));
  c_pol_scan_release4 :
  cover property (i_scan && (i_released == 4));
endmodule

bind shm_vol_top shm_vol_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_lost         (evt_lost),
    .i_mode_flip    (mode_armed && ms_tick),
    .i_verdict_stall(o_m_axis_verdict_tvalid && !i_m_axis_verdict_tready),
    .i_hold         (u_verdict.hold_r),
    .i_desc_valid   (i_s_axis_desc_tvalid)
);

bind shm_vol_cfg shm_vol_cover_cfg u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wsalt_pending(wsalt_pending),
    .i_window_end   (i_window_end)
);

bind shm_vol_cms shm_vol_cover_cms u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_s7_load  (s7_load),
    .i_s7_index (i_s7.hash.row_index),
    .i_wr_en    (wr_en_r),
    .i_wr       (wr_r),
    .i_s8_read  (i_s8.valid && i_s8.cms_read),
    .i_s8_hop   (hop),
    .i_hdr_write(hdr_read && !i_s8_listed),
    .i_sw_read  (sw_read),
    .i_scan     (scan_item),
    .i_overdue  (s8_overdue_r),
    .i_retire   (retire),
    .i_count    (count),
    .i_incr     (i_s8.incr)
);

bind shm_vol_pol shm_vol_cover_pol u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s4_from_s10(s4_reads && s10_wr_r && (s10_set_r == i_s4.hash.pol_set)),
    .i_s4_from_s9(s4_reads && s9_wr_r && (s9_set_r == i_s4.hash.pol_set)),
    .i_s5_update(s5_reads && s9_wr_r && (s9_set_r == i_s5.hash.pol_set)),
    .i_s6_update(s6_reads && s9_wr_r && (s9_set_r == i_s6.hash.pol_set)),
    .i_s7_update(s7_reads && s9_wr_r && (s9_set_r == i_s7.hash.pol_set)),
    .i_s8_uses_row(u_decide.is_hdr || u_decide.o_sw_done || u_decide.is_scan),
    .i_s8_forward(s8_forward),
    .i_insert_ok(u_decide.insert_ok),
    .i_key_expired(u_decide.key_expired),
    .i_any_free(u_decide.any_free),
    .i_try(!u_decide.key_live && ((u_decide.is_hdr && i_s8_cross) || u_decide.is_sw_insert)),
    .i_hdr_refused(u_decide.is_hdr && !u_decide.key_live && i_s8_cross && !u_decide.can_store),
    .i_gen_current(u_decide.gen_current),
    .i_ovf_new(u_decide.ovf_new),
    .i_outcome(o_s8_outcome),
    .i_tat_ahead(u_decide.tat_ahead),
    .i_refresh(u_decide.refresh),
    .i_sw_update(u_decide.is_sw_insert && u_decide.key_live),
    .i_sw_delete(u_decide.is_sw_delete),
    .i_sw_read(u_decide.is_sw_read),
    .i_key_found(u_decide.key_found),
    .i_scan(u_decide.is_scan),
    .i_released(occupancy_dec)
);
