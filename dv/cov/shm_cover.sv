/* verilator lint_off DECLFILENAME */  // the cover modules of every unit share this file

module shm_cover (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_window_end_accept,
    input logic                   i_s8_crossing,
    input logic                   i_vfifo_busy,
    input logic                   i_hold,
    input logic                   i_s8_sw,
    input shm_pkg::sw_op_e        i_sw_op
);
  import shm_pkg::*;

  // a header accepted in a window-end cycle reaches s8 eight cycles later
  localparam int S8_DELAY = 8;

  logic [S8_DELAY:1] end_accept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_accept_r <= '0;
    end else begin
      end_accept_r <= {end_accept_r[S8_DELAY-1:1], i_window_end_accept};
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // crossing and verdict flow
  c_crossing_at_window_end :
  cover property (end_accept_r[S8_DELAY] && i_s8_crossing);
  c_verdict_fifo_busy :
  cover property (i_vfifo_busy);
  c_hold_flag :
  cover property (i_hold);

  // software op codes at s8
  c_op_bl_insert :
  cover property (i_s8_sw && (i_sw_op == OP_BL_INSERT));
  c_op_bl_delete :
  cover property (i_s8_sw && (i_sw_op == OP_BL_DELETE));
  c_op_bl_read :
  cover property (i_s8_sw && (i_sw_op == OP_BL_READ));
  c_op_sk_insert :
  cover property (i_s8_sw && (i_sw_op == OP_SK_INSERT));
  c_op_sk_delete :
  cover property (i_s8_sw && (i_sw_op == OP_SK_DELETE));
  c_op_sk_read :
  cover property (i_s8_sw && (i_sw_op == OP_SK_READ));
endmodule

module shm_cover_sketch (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_s7_load,
    input logic [3:0] i_s7_match,
    input logic       i_s8_read,
    input logic       i_s8_hop,
    input logic       i_s8_header,
    input logic       i_s8_overdue,
    input logic       i_scan_clear,
    input logic       i_reported_old_hit,
    input logic       i_restamp,
    input logic       i_refused_free,
    input logic       i_held_victim,
    input logic       i_both_reported,
    input logic       i_uncounted_reported,
    input logic       i_scan_retire,
    input logic       i_refused,
    input logic       i_claim_wait,
    input logic       i_claimed,
    input logic       i_claim_valid,
    input logic       i_replaced,
    input logic       i_taken,
    input logic       i_contest,
    input logic       i_way,
    input logic [1:0] i_held,
    input logic [1:0] i_established,
    input logic [1:0] i_active,
    input logic [1:0] i_above_one
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // the youngest matching hop wins at s7
  c_sk_forward_hop2 :
  cover property (i_s7_load && i_s7_match[0]);
  c_sk_forward_hop3 :
  cover property (i_s7_load && i_s7_match[1] && !i_s7_match[0]);
  c_sk_forward_hop4 :
  cover property (i_s7_load && i_s7_match[2] && (i_s7_match[1:0] == '0));
  c_sk_forward_hop5 :
  cover property (i_s7_load && i_s7_match[3] && (i_s7_match[2:0] == '0));
  c_sk_forward_last_hop :
  cover property (i_s8_read && i_s8_hop);

  // overdue sets
  c_overdue_read :
  cover property (i_s8_read && i_s8_header && i_s8_overdue);
  c_overdue_cleared :
  cover property (i_scan_clear && i_s8_overdue);

  // held reported slots and admission
  c_sk_reported_old_hit :
  cover property (i_reported_old_hit);
  c_sk_restamp :
  cover property (i_restamp);
  c_sk_restamp_last_hop :
  cover property (i_restamp && i_s8_hop);
  c_sk_refused_free :
  cover property (i_refused_free);
  c_sk_held_victim :
  cover property (i_held_victim);
  c_sk_both_reported :
  cover property (i_both_reported);
  c_sk_uncounted_reported :
  cover property (i_uncounted_reported);
  c_sk_scan_retire_reported :
  cover property (i_scan_retire);

  // replacement of a held way
  c_sk_refused :
  cover property (i_refused);
  c_sk_refused_step :
  cover property (i_refused && i_established[i_way]);
  c_sk_refused_unestablished :
  cover property (i_refused && !i_established[i_way]);
  c_sk_refused_beside_open :
  cover property (i_refused && !i_established[!i_way]);
  c_sk_refused_spent :
  cover property (i_refused && !i_established[i_way] && i_established[!i_way] &&
                  i_above_one[i_way]);
  c_sk_replaced_established :
  cover property (i_replaced && !i_active[i_way] && (&i_established));
  c_sk_tie_older_way0 :
  cover property (i_contest && (i_established == '0) && (i_active == '0) && !i_way);
  c_sk_tie_older_way1 :
  cover property (i_contest && (i_established == '0) && (i_active == '0) && i_way);
  c_sk_take_beside_active :
  cover property (i_taken && i_held[!i_way] && i_active[!i_way]);
  c_sk_take_capped :
  cover property (i_taken && i_held[!i_way] && i_above_one[!i_way]);

  // claim of a refused source
  c_sk_claim_refused :
  cover property (i_refused && i_claimed);
  c_sk_claim_waits :
  cover property (i_claim_wait);
  c_sk_claim_replaced :
  cover property (i_replaced && i_claimed);
  c_sk_claim_taken :
  cover property (i_taken && i_claimed);
  c_sk_claim_cleared_other :
  cover property ((i_replaced || i_taken) && i_claim_valid && !i_claimed);
endmodule

module shm_cover_bl (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_s4_from_s9,
    input logic       i_s4_from_s10,
    input logic       i_s5_update,
    input logic       i_s6_update,
    input logic       i_s7_update,
    input logic       i_s8_last_hop,
    input logic       i_crossing_full,
    input logic       i_refresh,
    input logic       i_replace,
    input logic       i_retry_done,
    input logic       i_retry_refused,
    input logic       i_stale_refused,
    input logic       i_scan,
    input logic [2:0] i_scan_releases
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // forwarding
  c_bl_s4_from_s9 :
  cover property (i_s4_from_s9);
  c_bl_s4_from_s10 :
  cover property (i_s4_from_s10);
  c_bl_update_s5 :
  cover property (i_s5_update);
  c_bl_update_s6 :
  cover property (i_s6_update);
  c_bl_update_s7 :
  cover property (i_s7_update);
  c_bl_last_hop :
  cover property (i_s8_last_hop);

  // insert outcomes
  c_crossing_refused_full :
  cover property (i_crossing_full);
  c_refresh :
  cover property (i_refresh);
  c_replace :
  cover property (i_replace);
  c_retry_done :
  cover property (i_retry_done);
  c_retry_refused :
  cover property (i_retry_refused);
  c_stale_refused :
  cover property (i_stale_refused);

  // scanner
  c_scan_four_releases :
  cover property (i_scan && (i_scan_releases == 3'd4));
endmodule

module shm_cover_age (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_sketch_only,
    input logic i_time_step
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  c_scan_sketch_only :
  cover property (i_scan_sketch_only);
  c_time_step :
  cover property (i_time_step);
endmodule

module shm_cover_cfg (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_commit_waits,
    input logic i_mode_flip,
    input logic i_wsalt_apply
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  c_commit_waits :
  cover property (i_commit_waits);
  c_mode_commit_at_tick :
  cover property (i_mode_flip);
  c_wsalt_at_window_end :
  cover property (i_wsalt_apply);
endmodule

module shm_cover_evt (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] i_lost
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  c_event_loss :
  cover property (i_lost != '0);
endmodule

bind shm_top shm_cover u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_window_end_accept(hdr_accept && window_end),
    .i_s8_crossing      (stage[8].valid && (s8_outcome == shm_pkg::SK_CROSSING)),
    .i_vfifo_busy       (!u_verdict.vfifo_empty),
    .i_hold             (u_verdict.hold_r),
    .i_s8_sw            (stage[8].valid && (stage[8].ctx.kind == shm_pkg::ITEM_SW)),
    .i_sw_op            (sw_cmd.op)
);

bind shm_sketch shm_cover_sketch u_cover (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_s7_load           (s7_load),
    .i_s7_match          (s7_match),
    .i_s8_read           (i_s8.valid && i_s8.sk_read),
    .i_s8_hop            (hop),
    .i_s8_header         (i_s8.ctx.kind == shm_pkg::ITEM_HDR),
    .i_s8_overdue        (s8_overdue_r),
    .i_scan_clear        (scan_active && (|expired)),
    .i_reported_old_hit  (hdr_active && reported_hit && !fresh[way]),
    .i_restamp           (hdr_active && reported_hit && !i_s8_can_insert && !fresh[way]),
    .i_refused_free      (hdr_active && i_s8.counted && !hit_any && !admitted && !(&held)),
    .i_held_victim       (hdr_active && i_s8.counted && !hit_any && admitted && (|(held & ~fresh))),
    .i_both_reported     (hdr_active && i_s8.counted && !hit_any && admitted && (&held_reported)),
    .i_uncounted_reported(hdr_active && !i_s8.counted && reported_hit),
    .i_scan_retire       (scan_active && !s8_overdue_r && (|(expired & {row[1].reported, row[0].reported}))),
    .i_refused           (hdr_active && i_s8.counted && refused),
    .i_claim_wait        (hdr_active && i_s8.counted && !hit_any && admitted && contested &&
                          ranked.active[way] && !refused),
    .i_claimed           (!i_s8.hash.admit && admitted),
    .i_claim_valid       (claim.valid),
    .i_replaced          (hdr_active && i_s8.counted && tracked && !hit_any && contested),
    .i_taken             (hdr_active && i_s8.counted && tracked && !hit_any && !contested),
    .i_contest           (hdr_active && i_s8.counted && !hit_any && admitted && contested),
    .i_way               (way),
    .i_held              (held),
    .i_established       (ranked.established),
    .i_active            (ranked.active),
    .i_above_one         ({row[1].activity > 1, row[0].activity > 1})
);

bind shm_bl shm_cover_bl u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_s4_from_s9   (s4_reads && s9_wr_r && (s9_set_r == i_s4.hash.bl_set)),
    .i_s4_from_s10  (s4_reads && s10_wr_r && (s10_set_r == i_s4.hash.bl_set)),
    .i_s5_update    (s5_reads && s9_wr_r && (s9_set_r == i_s5.hash.bl_set)),
    .i_s6_update    (s6_reads && s9_wr_r && (s9_set_r == i_s6.hash.bl_set)),
    .i_s7_update    (s7_reads && s9_wr_r && (s9_set_r == i_s7.hash.bl_set)),
    .i_s8_last_hop  ((s8_hdr || s8_sw_insert || s8_sw_delete || s8_sw_read || s8_scan) && s8_forward),
    .i_crossing_full(hdr_insert && !i_s8_retry && overflow_rec && gen_current),
    .i_refresh      (insert_ok && key_expired),
    .i_replace      (insert_ok && !key_expired && !any_free),
    .i_retry_done   (hdr_insert && i_s8_retry && can_store),
    .i_retry_refused(hdr_insert && i_s8_retry && !can_store),
    .i_stale_refused(insert_try && !gen_current),
    .i_scan         (s8_scan),
    .i_scan_releases(occupancy_dec)
);

bind shm_age shm_cover_age u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_scan_sketch_only(scan_inject && !scan_bl),
    .i_time_step       (time_step)
);

bind shm_cfg shm_cover_cfg u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_commit_waits(commit_pending && i_bank_inflight[!bank]),
    .i_mode_flip   (o_mode_armed && i_ms_tick),
    .i_wsalt_apply (wsalt_apply)
);

bind shm_evt shm_cover_evt u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_lost (o_lost)
);
