module shm_syn_age
  import shm_syn_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic      [      TIME_BITS-1:0] i_time_ns,
    input  logic                            i_s_axis_desc_tvalid,
    input  logic                            i_desc_ready,
    input  logic                            i_sw_pending,
    input  logic      [    EVT_COUNT_W-1:0] i_evt_count,
    input  logic      [     SLOT_SEC_W-1:0] i_slot_sec,
    input  logic      [SCAN_INTERVAL_W-1:0] i_scan_interval,
    input  logic                            i_grace_start,
    input  logic      [      TIMEOUT_W-1:0] i_grace_ms,
    input  logic                            i_clear_req,
    output logic                            o_hdr_accept,
    output logic                            o_sw_taken,
    output logic                            o_item_valid,
    output item_ctx_t                       o_ctx,
    output logic                            o_init_done,
    output logic      [        MS_BITS-1:0] o_ms,
    output logic      [      SLOT_BITS-1:0] o_slot,
    output logic                            o_grace,
    output logic                            o_clear_running,
    output logic                            o_time_step,
    output logic                            o_scan_wait
);

  // initialization
  localparam int INIT_COUNT_W = $clog2(SETS + STAGE_WRITE + 1);
  localparam logic [INIT_COUNT_W-1:0] INIT_ITEMS = INIT_COUNT_W'(SETS);
  localparam logic [INIT_COUNT_W-1:0] INIT_LAST_BUSY = INIT_COUNT_W'(SETS + STAGE_WRITE - 1);

  // slot length in milliseconds
  localparam int SLOT_MS_W = $clog2(SLOT_SEC_MAX * 1000 + 1);
  localparam logic [SLOT_MS_W-1:0] MS_PER_SEC = SLOT_MS_W'(1000);
  localparam logic [SLOT_MS_W-1:0] SLOT_MS_RESET = SLOT_MS_W'(SLOT_SEC_RESET * 1000);

  localparam logic [SCAN_POS_W-1:0] SCAN_POS_LAST = SCAN_POS_W'(SCAN_OPS - 1);

  logic [INIT_COUNT_W-1:0] init_count_r;
  logic [INIT_COUNT_W-1:0] init_count_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic init_inject;

  logic hdr_accept;
  logic ms_tick;
  logic time_step;
  logic [MS_BITS-1:0] ms;

  logic [SLOT_BITS-1:0] slot_r;
  logic [SLOT_BITS-1:0] slot_nxt;
  logic [SLOT_MS_W-1:0] slot_len_r;
  logic [SLOT_MS_W-1:0] slot_len_nxt;
  logic [SLOT_MS_W-1:0] slot_elapsed_r;
  logic [SLOT_MS_W-1:0] slot_elapsed_nxt;
  logic [SLOT_MS_W-1:0] slot_len_set;
  logic slot_advance;

  logic [TIMEOUT_W-1:0] grace_left_r;
  logic [TIMEOUT_W-1:0] grace_left_nxt;

  logic sw_inject;
  logic scan_inject;
  logic [SCAN_POS_W-1:0] scan_pos;
  logic pass_start;
  logic pass_end;
  logic clear_pending_r;
  logic clear_pending_nxt;
  logic clear_active_r;
  logic clear_active_nxt;
  logic scan_clear;

  assign hdr_accept = i_s_axis_desc_tvalid && i_desc_ready;

  // initialization sweep
  // the input opens once the last init write has reached the table at S21
  always_comb begin
    init_inject = i_rst_n && (init_count_r < INIT_ITEMS);
    init_count_nxt = init_done_r ? init_count_r : init_count_r + INIT_COUNT_W'(1);
    init_done_nxt = init_done_r || (init_count_r == INIT_LAST_BUSY);
  end

  // millisecond clock
  /* verilator lint_off UNUSEDSIGNAL */  // the proxy has no windows
  logic time_window_end;
  logic time_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  shm_time_base #(
      .TIME_W       (TIME_BITS),
      .MS_W         (MS_BITS),
      .WINDOW_W     (1),
      .EPOCH_W      (1),
      .NS_PER_MS    (NS_PER_MS),
      .STEP_LIMIT_NS(STEP_LIMIT_NS)
  ) u_time_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time_ns   (i_time_ns),
      .i_window_ms (1'b1),
      .i_mode_flip (1'b0),
      .o_ms_tick   (ms_tick),
      .o_time_step (time_step),
      .o_window_end(time_window_end),
      .o_ms        (ms),
      .o_epoch     (time_epoch)
  );

  // slot counter
  // the length is taken only at an advance, so a commit never moves the slot of an issued cookie
  always_comb begin
    slot_len_set = SLOT_MS_W'(i_slot_sec) * MS_PER_SEC;
    slot_advance = ms_tick && ((slot_elapsed_r + SLOT_MS_W'(1)) >= slot_len_r);

    slot_nxt = slot_r;
    slot_elapsed_nxt = slot_elapsed_r;
    slot_len_nxt = slot_len_r;
    if (slot_advance) begin
      slot_nxt = slot_r + SLOT_BITS'(1);
      slot_elapsed_nxt = '0;
      slot_len_nxt = slot_len_set;
    end else if (ms_tick) begin
      slot_elapsed_nxt = slot_elapsed_r + SLOT_MS_W'(1);
    end
  end

  // grace timer
  always_comb begin
    grace_left_nxt = grace_left_r;
    if (i_grace_start) begin
      grace_left_nxt = i_grace_ms;
    end else if (ms_tick && (grace_left_r != '0)) begin
      grace_left_nxt = grace_left_r - TIMEOUT_W'(1);
    end
  end

  // slot arbitration
  /* verilator lint_off UNUSEDSIGNAL */  // every scan op is a long one here
  logic scan_long;
  /* verilator lint_on UNUSEDSIGNAL */

  shm_scan_sched #(
      .INTERVAL_W (SCAN_INTERVAL_W),
      .PENDING_MAX(SCAN_PENDING_MAX),
      .GAP        (SCAN_GAP),
      .COUNT_W    (EVT_COUNT_W),
      .STAGES     (STAGE_WRITE),
      .RECS       (SCAN_RECS),
      .HDR_RECS   (HDR_RECS),
      .SW_RECS    (SW_RECS),
      .ROOM_LIMIT (EFIFO_DEPTH),
      .SCAN_ROOM  (1'b1)
  ) u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done_r),
      .i_hdr_accept   (hdr_accept),
      .i_sw_pending   (i_sw_pending),
      .i_scan_interval(i_scan_interval),
      .i_evt_count    (i_evt_count),
      .o_sw_inject    (sw_inject),
      .o_scan_inject  (scan_inject),
      .o_scan_long    (scan_long),
      .o_scan_wait    (o_scan_wait)
  );

  // scan position, sub-table by sub-table
  /* verilator lint_off UNUSEDSIGNAL */  // one pointer is enough here
  logic sweep_table_pos;
  logic sweep_cur_old;
  logic sweep_prev_old;
  logic sweep_overdue;
  /* verilator lint_on UNUSEDSIGNAL */

  shm_sweep #(
      .SETS      (SCAN_OPS),
      .TABLE_SETS(1),
      .AGE_W     (1),
      .AGE_LIMIT (1),
      .AGE_MAX   (1)
  ) u_sweep (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done_r),
      .i_scan         (scan_inject),
      .i_scan_long    (1'b0),
      .i_window_end   (1'b0),
      .o_sweep_pos    (scan_pos),
      .o_table_pos    (sweep_table_pos),
      .o_cur_pass_old (sweep_cur_old),
      .o_prev_pass_old(sweep_prev_old),
      .o_overdue      (sweep_overdue)
  );

  // clear pass
  // a request waits for the first scan op of a pass and stays pending when it meets that op
  always_comb begin
    pass_start = scan_inject && (scan_pos == '0);
    pass_end = scan_inject && (scan_pos == SCAN_POS_LAST);
    scan_clear = clear_active_r || (clear_pending_r && (scan_pos == '0));

    clear_active_nxt = clear_active_r;
    if (pass_start) begin
      clear_active_nxt = clear_pending_r;
    end
    if (pass_end) begin
      clear_active_nxt = 1'b0;
    end

    clear_pending_nxt = clear_pending_r;
    if (pass_start) begin
      clear_pending_nxt = 1'b0;
    end
    if (i_clear_req) begin
      clear_pending_nxt = 1'b1;
    end
  end

  // item context
  always_comb begin
    o_ctx = '0;
    o_ctx.kind = ITEM_HDR;
    o_ctx.ms = ms;
    o_ctx.slot = slot_r;
    o_ctx.grace = grace_left_r != '0;

    if (init_inject) begin
      o_ctx.kind = ITEM_INIT;
      o_ctx.maint_pos = SCAN_POS_W'(init_count_r);
    end else if (sw_inject) begin
      o_ctx.kind = ITEM_SW;
    end else if (scan_inject) begin
      o_ctx.kind = ITEM_SCAN;
      o_ctx.clear = scan_clear;
      o_ctx.maint_pos = scan_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r <= 1'b0;
      slot_r <= '0;
      slot_len_r <= SLOT_MS_RESET;
      slot_elapsed_r <= '0;
      grace_left_r <= '0;
      clear_pending_r <= 1'b0;
      clear_active_r <= 1'b0;
    end else begin
      init_count_r <= init_count_nxt;
      init_done_r <= init_done_nxt;
      slot_r <= slot_nxt;
      slot_len_r <= slot_len_nxt;
      slot_elapsed_r <= slot_elapsed_nxt;
      grace_left_r <= grace_left_nxt;
      clear_pending_r <= clear_pending_nxt;
      clear_active_r <= clear_active_nxt;
    end
  end

  assign o_hdr_accept = hdr_accept;
  assign o_sw_taken = sw_inject;
  assign o_item_valid = hdr_accept || init_inject || sw_inject || scan_inject;
  assign o_init_done = init_done_r;
  assign o_ms = ms;
  assign o_slot = slot_r;
  assign o_grace = grace_left_r != '0;
  assign o_clear_running = clear_pending_r || clear_active_r;
  assign o_time_step = time_step;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // arbitration
  a_controls_known :
  assert property (!$isunknown(
      {i_s_axis_desc_tvalid, i_desc_ready, i_sw_pending, i_grace_start, i_clear_req}
  ));
  a_one_item :
  assert property ($onehot0({hdr_accept, init_inject, sw_inject, scan_inject}));
  a_no_header_before_init :
  assert property (hdr_accept |-> init_done_r);
  a_init_first :
  assert property ((sw_inject || scan_inject) |-> init_done_r);
  a_init_in_order :
  assert property (init_inject && (init_count_r != '0) |-> $past(
      init_inject
  ) && (init_count_r == $past(
      init_count_r
  ) + INIT_COUNT_W'(1)));

  // slot counter and timers
  a_slot_step :
  assert property ((slot_nxt == slot_r) || ((slot_nxt == slot_r + SLOT_BITS'(1)) && ms_tick));
  a_slot_len_range :
  assert property ((slot_len_r >= MS_PER_SEC) && (slot_len_r <= SLOT_MS_W'(SLOT_SEC_MAX * 1000)));
  a_grace_counts_down :
  assert property (!i_grace_start && !ms_tick |=> $stable(grace_left_r));

  // scan ops
  a_clear_only_on_scan :
  assert property (o_ctx.clear |-> scan_inject);
  a_clear_pass_whole :
  assert property (clear_active_r && scan_inject && (scan_pos != SCAN_POS_LAST) |=> clear_active_r);
  a_clear_starts_at_boundary :
  assert property (!clear_active_r ##1 clear_active_r |-> $past(pass_start));
`endif

endmodule
