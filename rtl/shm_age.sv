module shm_age
  import shm_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [         TIME_BITS-1:0] i_time_ns,
    input  logic                               i_hdr_accept,
    input  logic      [    WINDOW_MS_BITS-1:0] i_window_ms,
    input  logic      [SCAN_INTERVAL_BITS-1:0] i_scan_interval,
    input  logic                               i_mode_flip,
    input  logic                               i_sw_pending,
    input  sw_op_e                             i_sw_op,
    input  logic      [       EVT_COUNT_W-1:0] i_evt_count,
    output logic                               o_init_done,
    output logic                               o_inject,
    output item_ctx_t                          o_ctx,
    output logic                               o_sw_take,
    output logic                               o_ms_tick,
    output logic                               o_window_end,
    output logic      [           MS_BITS-1:0] o_ms,
    output logic      [        EPOCH_BITS-1:0] o_epoch,
    output logic                               o_scan_wait,
    output logic                               o_time_step,
    output logic                               o_overdue
);

  // initialization
  localparam int INIT_COUNT_W = $clog2(SK_SETS + PIPE_LAST + 1);
  localparam logic [INIT_COUNT_W-1:0] INIT_ITEMS = INIT_COUNT_W'(SK_SETS);
  localparam logic [INIT_COUNT_W-1:0] INIT_BL_ITEMS = INIT_COUNT_W'(BL_SETS);
  localparam logic [INIT_COUNT_W-1:0] INIT_LAST_BUSY = INIT_COUNT_W'(SK_SETS + PIPE_LAST - 1);

  // windows and scan schedule
  localparam int WINDOW_W = $bits(i_window_ms);
  localparam int EPOCH_W = $bits(o_epoch);
  localparam int TIMER_W = $bits(i_scan_interval);
  localparam int SCAN_DUE_W = $clog2(SCAN_PENDING_MAX + 1);
  localparam logic [SCAN_DUE_W-1:0] SCAN_DUE_MAX = SCAN_DUE_W'(SCAN_PENDING_MAX);
  localparam int SCAN_HISTORY = SCAN_GAP - 1;

  // event room
  localparam int EVT_STAGE = 9;
  localparam int WORST_W = $clog2(RECS_PER_ITEM + 1);
  localparam logic [WORST_W-1:0] WORST_HDR = WORST_W'(2);
  localparam logic [WORST_W-1:0] WORST_SW = WORST_W'(2);
  localparam logic [WORST_W-1:0] WORST_SCAN_BL = WORST_W'(RECS_PER_ITEM);
  localparam int ROOM_W = $clog2(2 ** $bits(i_evt_count) + (EVT_STAGE + 1) * RECS_PER_ITEM);
  localparam logic [ROOM_W-1:0] ROOM_LIMIT = ROOM_W'(EFIFO_MAINT_LIMIT);

  // sweep
  localparam logic [SK_SET_W-1:0] SK_LAST = SK_SET_W'(SK_SETS - 1);
  localparam logic [BL_SET_W-1:0] BL_LAST = BL_SET_W'(BL_SETS - 1);
  localparam int AGE_W = STAMP_BITS;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_OLD = AGE_W'(STAMP_AGE_LIMIT);

  logic [INIT_COUNT_W-1:0] init_count_r;
  logic [INIT_COUNT_W-1:0] init_count_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic init_inject;
  logic init_bl;

  logic time_step;
  logic ms_tick;
  logic window_end;
  logic [MS_BITS-1:0] ms_now;
  logic [EPOCH_W-1:0] epoch_now;

  logic [TIMER_W-1:0] scan_timer_r;
  logic [TIMER_W-1:0] scan_timer_nxt;
  logic scan_fall_due;
  logic [SCAN_DUE_W-1:0] scan_due_r;
  logic [SCAN_DUE_W-1:0] scan_due_nxt;
  logic [SCAN_DUE_W:0] scan_due_sum;
  logic [SCAN_HISTORY-1:0] scan_recent_r;
  logic [SCAN_HISTORY-1:0] scan_recent_nxt;

  logic [EVT_STAGE-1:0][WORST_W-1:0] worst_r;
  logic [EVT_STAGE-1:0][WORST_W-1:0] worst_nxt;
  logic [WORST_W-1:0] worst_now;
  logic [ROOM_W-1:0] room_used;
  logic room_sw;
  logic room_scan_bl;

  logic free_slot;
  logic sw_inject;
  logic scan_ready;
  logic scan_inject;
  logic scan_bl;

  logic [SK_SET_W-1:0] sk_ptr_r;
  logic [SK_SET_W-1:0] sk_ptr_nxt;
  logic [BL_SET_W-1:0] bl_ptr_r;
  logic [BL_SET_W-1:0] bl_ptr_nxt;
  logic pass_end;
  logic [AGE_W-1:0] cur_age_r;
  logic [AGE_W-1:0] cur_age_nxt;
  logic [AGE_W-1:0] cur_age_counted;
  logic [AGE_W-1:0] prev_age_r;
  logic [AGE_W-1:0] prev_age_nxt;
  logic [AGE_W-1:0] prev_age_counted;
  logic cur_pass_old;
  logic prev_pass_old;

  // the worst case is two records for every software op code
  logic sw_op_unused;
  assign sw_op_unused = ^i_sw_op;

  // initialization sequence
  always_comb begin
    init_inject = i_rst_n && (init_count_r < INIT_ITEMS);
    init_bl = init_count_r < INIT_BL_ITEMS;
    init_count_nxt = init_done_r ? init_count_r : init_count_r + INIT_COUNT_W'(1);
    init_done_nxt = init_done_r || (init_count_r == INIT_LAST_BUSY);
  end

  // millisecond clock and window epoch
  shm_time_base #(
      .TIME_W       (TIME_BITS),
      .MS_W         (MS_BITS),
      .WINDOW_W     (WINDOW_W),
      .EPOCH_W      (EPOCH_W),
      .NS_PER_MS    (NS_PER_MS),
      .STEP_LIMIT_NS(STEP_LIMIT_NS)
  ) u_time (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time_ns   (i_time_ns),
      .i_window_ms (i_window_ms),
      .i_mode_flip (i_mode_flip),
      .o_ms_tick   (ms_tick),
      .o_time_step (time_step),
      .o_window_end(window_end),
      .o_ms        (ms_now),
      .o_epoch     (epoch_now)
  );

  // scan timer
  always_comb begin
    scan_fall_due = init_done_r &&
      (({1'b0, scan_timer_r} + (TIMER_W + 1)'(1)) >= {1'b0, i_scan_interval});

    if (!init_done_r || scan_fall_due) begin
      scan_timer_nxt = '0;
    end else begin
      scan_timer_nxt = scan_timer_r + TIMER_W'(1);
    end
  end

  // event room
  always_comb begin
    room_used = ROOM_W'(i_evt_count);
    for (int k = 0; k < EVT_STAGE; k++) begin
      room_used = room_used + ROOM_W'(worst_r[k]);
    end

    room_sw = (room_used + ROOM_W'(WORST_SW)) <= ROOM_LIMIT;
    room_scan_bl = (room_used + ROOM_W'(WORST_SCAN_BL)) <= ROOM_LIMIT;
  end

  // slot arbitration
  // nothing is injected in a reset cycle, because the pipeline drops it
  always_comb begin
    free_slot = i_rst_n && init_done_r && !i_hdr_accept;
    scan_ready = (scan_due_r != '0) && (scan_recent_r == '0);
    sw_inject = free_slot && i_sw_pending && room_sw;
    scan_inject = free_slot && !sw_inject && scan_ready;
    scan_bl = scan_inject && room_scan_bl;

    worst_now = '0;
    if (i_hdr_accept) begin
      worst_now = WORST_HDR;
    end else if (sw_inject) begin
      worst_now = WORST_SW;
    end else if (scan_bl) begin
      worst_now = WORST_SCAN_BL;
    end
    worst_nxt = {worst_r[EVT_STAGE-2:0], worst_now};

    scan_recent_nxt = {scan_recent_r[SCAN_HISTORY-2:0], scan_inject};
  end

  // due scan ops
  always_comb begin
    scan_due_sum = {1'b0, scan_due_r} + (SCAN_DUE_W + 1)'(scan_fall_due) -
      (SCAN_DUE_W + 1)'(scan_inject);

    if (scan_due_sum > {1'b0, SCAN_DUE_MAX}) begin
      scan_due_nxt = SCAN_DUE_MAX;
    end else begin
      scan_due_nxt = scan_due_sum[SCAN_DUE_W-1:0];
    end
  end

  // sweep pointers and pass ages
  always_comb begin
    pass_end   = scan_inject && (sk_ptr_r == SK_LAST);

    sk_ptr_nxt = sk_ptr_r;
    if (scan_inject) begin
      sk_ptr_nxt = (sk_ptr_r == SK_LAST) ? '0 : sk_ptr_r + SK_SET_W'(1);
    end

    bl_ptr_nxt = bl_ptr_r;
    if (scan_bl) begin
      bl_ptr_nxt = (bl_ptr_r == BL_LAST) ? '0 : bl_ptr_r + BL_SET_W'(1);
    end

    cur_age_counted = cur_age_r;
    if (window_end && (cur_age_r != AGE_MAX)) begin
      cur_age_counted = cur_age_r + AGE_W'(1);
    end

    prev_age_counted = prev_age_r;
    if (window_end && (prev_age_r != AGE_MAX)) begin
      prev_age_counted = prev_age_r + AGE_W'(1);
    end

    cur_age_nxt  = cur_age_counted;
    prev_age_nxt = prev_age_counted;
    if (!init_done_r) begin
      cur_age_nxt  = '0;
      prev_age_nxt = '0;
    end else if (pass_end) begin
      cur_age_nxt  = '0;
      prev_age_nxt = cur_age_counted;
    end

    cur_pass_old  = cur_age_r >= AGE_OLD;
    prev_pass_old = prev_age_r >= AGE_OLD;
  end

  // item context
  always_comb begin
    o_ctx = '0;
    o_ctx.kind = ITEM_HDR;
    o_ctx.ms = ms_now;
    o_ctx.epoch = epoch_now[STAMP_BITS-1:0];
    o_ctx.sweep_pos = sk_ptr_r;
    o_ctx.cur_pass_old = cur_pass_old;
    o_ctx.prev_pass_old = prev_pass_old;

    if (init_inject) begin
      o_ctx.kind = ITEM_INIT;
      o_ctx.scan_sk = 1'b1;
      o_ctx.scan_bl = init_bl;
      o_ctx.maint_sk_set = init_count_r[SK_SET_W-1:0];
      o_ctx.maint_bl_set = init_count_r[BL_SET_W-1:0];
    end else if (sw_inject) begin
      o_ctx.kind = ITEM_SW;
    end else if (scan_inject) begin
      o_ctx.kind = ITEM_SCAN;
      o_ctx.scan_sk = 1'b1;
      o_ctx.scan_bl = scan_bl;
      o_ctx.maint_sk_set = sk_ptr_r;
      o_ctx.maint_bl_set = bl_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r <= 1'b0;
      scan_timer_r <= '0;
      scan_due_r <= '0;
      scan_recent_r <= '0;
      worst_r <= '0;
      sk_ptr_r <= '0;
      bl_ptr_r <= '0;
      cur_age_r <= '0;
      prev_age_r <= '0;
    end else begin
      init_count_r <= init_count_nxt;
      init_done_r <= init_done_nxt;
      scan_timer_r <= scan_timer_nxt;
      scan_due_r <= scan_due_nxt;
      scan_recent_r <= scan_recent_nxt;
      worst_r <= worst_nxt;
      sk_ptr_r <= sk_ptr_nxt;
      bl_ptr_r <= bl_ptr_nxt;
      cur_age_r <= cur_age_nxt;
      prev_age_r <= prev_age_nxt;
    end
  end

  assign o_init_done = init_done_r;
  assign o_inject = init_inject || sw_inject || scan_inject;
  assign o_sw_take = sw_inject;
  assign o_ms_tick = ms_tick;
  assign o_window_end = window_end;
  assign o_ms = ms_now;
  assign o_epoch = epoch_now;
  assign o_scan_wait = (scan_due_r != '0) && !scan_inject;
  assign o_time_step = time_step;
  assign o_overdue = prev_pass_old || (cur_pass_old && (sk_ptr_r != '0));

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // the previous pass began before the current one
  a_prev_pass_older :
  assert property (prev_age_r >= cur_age_r);

  // control inputs known
  a_controls_known :
  assert property (!$isunknown({i_hdr_accept, i_sw_pending}));
  a_no_inject_on_header :
  assert property (!(o_inject && i_hdr_accept));
  a_no_header_before_init :
  assert property (!(i_hdr_accept && !init_done_r));
  a_sw_take_pending :
  assert property (o_sw_take |-> i_sw_pending);
  a_scan_gap :
  assert property (scan_inject |=> !scan_inject ##1 !scan_inject ##1 !scan_inject);
  a_scan_bl_room :
  assert property (scan_bl |-> (room_used + ROOM_W'(WORST_SCAN_BL)) <= ROOM_LIMIT);
`endif

endmodule
