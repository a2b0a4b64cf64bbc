module shm_vol_age
  import shm_vol_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [         TIME_BITS-1:0] i_time_ns,
    input  logic                               i_hdr_accept,
    input  logic      [    WINDOW_MS_BITS-1:0] i_window_ms,
    input  logic      [SCAN_INTERVAL_BITS-1:0] i_scan_interval,
    input  logic                               i_mode_flip,
    input  logic                               i_sw_pending,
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
  localparam int INIT_COUNT_W = $clog2(CMS_DEPTH + PIPE_LAST + 1);
  localparam logic [INIT_COUNT_W-1:0] INIT_ITEMS = INIT_COUNT_W'(CMS_DEPTH);
  localparam logic [INIT_COUNT_W-1:0] INIT_POL_ITEMS = INIT_COUNT_W'(POL_SETS);
  localparam logic [INIT_COUNT_W-1:0] INIT_LAST_BUSY = INIT_COUNT_W'(CMS_DEPTH + PIPE_LAST - 1);

  // scan schedule
  localparam int TIMER_W = $bits(i_scan_interval);
  localparam int SCAN_DUE_W = $clog2(SCAN_PENDING_MAX + 1);
  localparam logic [SCAN_DUE_W-1:0] SCAN_DUE_MAX = SCAN_DUE_W'(SCAN_PENDING_MAX);
  localparam int SCAN_HISTORY = SCAN_GAP - 1;

  // event room
  localparam int EVT_STAGE = 9;
  localparam int WORST_W = $clog2(RECS_PER_ITEM + 1);
  localparam logic [WORST_W-1:0] WORST_HDR = WORST_W'(2);
  localparam logic [WORST_W-1:0] WORST_SW = WORST_W'(2);
  localparam logic [WORST_W-1:0] WORST_SCAN_POL = WORST_W'(RECS_PER_ITEM);
  localparam int ROOM_W = $clog2(2 ** $bits(i_evt_count) + (EVT_STAGE + 1) * RECS_PER_ITEM);
  localparam logic [ROOM_W-1:0] ROOM_LIMIT = ROOM_W'(EFIFO_MAINT_LIMIT);

  // sweep
  localparam logic [CMS_IDX_W-1:0] CMS_LAST = CMS_IDX_W'(CMS_DEPTH - 1);
  localparam logic [POL_SET_W-1:0] POL_LAST = POL_SET_W'(POL_SETS - 1);
  localparam int AGE_W = STAMP_BITS;
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(PASS_AGE_MAX);
  localparam logic [AGE_W-1:0] AGE_OLD = AGE_W'(STAMP_AGE_LIMIT);

  logic [INIT_COUNT_W-1:0] init_count_r;
  logic [INIT_COUNT_W-1:0] init_count_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic init_inject;
  logic init_pol;
  logic [POL_SET_W-1:0] init_set;

  logic time_step;
  logic ms_tick;
  logic window_end;
  logic [MS_BITS-1:0] ms;
  logic [EPOCH_BITS-1:0] epoch;

  logic started_r;
  logic [TIME_BITS-1:0] now_r;
  logic [TIME_BITS-1:0] now_nxt;
  logic [TIME_BITS-1:0] now_offset_r;
  logic [TIME_BITS-1:0] now_offset_nxt;
  logic [TIME_BITS-1:0] now_advance;
  logic now_jump;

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
  logic room_scan_pol;

  logic free_slot;
  logic sw_inject;
  logic scan_ready;
  logic scan_inject;
  logic scan_pol;

  logic [CMS_IDX_W-1:0] cms_ptr_r;
  logic [CMS_IDX_W-1:0] cms_ptr_nxt;
  logic [POL_SET_W-1:0] pol_ptr_r;
  logic [POL_SET_W-1:0] pol_ptr_nxt;
  logic pass_end;
  logic [AGE_W-1:0] cur_age_r;
  logic [AGE_W-1:0] cur_age_nxt;
  logic [AGE_W-1:0] cur_age_counted;
  logic [AGE_W-1:0] prev_age_r;
  logic [AGE_W-1:0] prev_age_nxt;
  logic [AGE_W-1:0] prev_age_counted;
  logic cur_pass_old;
  logic prev_pass_old;

  // initialization sequence
  always_comb begin
    init_inject = i_rst_n && (init_count_r < INIT_ITEMS);
    init_pol = init_count_r < INIT_POL_ITEMS;
    init_count_nxt = init_done_r ? init_count_r : init_count_r + INIT_COUNT_W'(1);
    init_done_nxt = init_done_r || (init_count_r == INIT_LAST_BUSY);
  end

  if (POL_SETS > 1) begin : g_init_set
    assign init_set = init_count_r[POL_SET_W-1:0];
  end else begin : g_init_set_single
    assign init_set = '0;
  end

  // millisecond clock, window and epoch
  shm_time_base #(
      .TIME_W       (TIME_BITS),
      .MS_W         (MS_BITS),
      .WINDOW_W     (WINDOW_MS_BITS),
      .EPOCH_W      (EPOCH_BITS),
      .NS_PER_MS    (NS_PER_MS),
      .STEP_LIMIT_NS(STEP_LIMIT_NS)
  ) u_time_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time_ns   (i_time_ns),
      .i_window_ms (i_window_ms),
      .i_mode_flip (i_mode_flip),
      .o_ms_tick   (ms_tick),
      .o_time_step (time_step),
      .o_window_end(window_end),
      .o_ms        (ms),
      .o_epoch     (epoch)
  );

  // monotonic nanosecond clock
  // now is kept as the previous bus value plus an offset that changes only on a step, so the
  // normal path is one 64-bit add and the step compare runs beside it
  always_comb begin
    now_jump = !started_r || time_step;
    now_advance = started_r ? TIME_BITS'(CLOCK_STEP_NS) : '0;

    if (now_jump) begin
      now_nxt = now_r + now_advance;
      now_offset_nxt = now_r + now_advance - i_time_ns;
    end else begin
      now_nxt = i_time_ns + now_offset_r;
      now_offset_nxt = now_offset_r;
    end
  end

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
    room_scan_pol = (room_used + ROOM_W'(WORST_SCAN_POL)) <= ROOM_LIMIT;
  end

  // slot arbitration
  // nothing is injected in a reset cycle, because the pipeline drops it
  always_comb begin
    free_slot = i_rst_n && init_done_r && !i_hdr_accept;
    scan_ready = (scan_due_r != '0) && (scan_recent_r == '0);
    sw_inject = free_slot && i_sw_pending && room_sw;
    scan_inject = free_slot && !sw_inject && scan_ready;
    scan_pol = scan_inject && room_scan_pol;

    worst_now = '0;
    if (i_hdr_accept) begin
      worst_now = WORST_HDR;
    end else if (sw_inject) begin
      worst_now = WORST_SW;
    end else if (scan_pol) begin
      worst_now = WORST_SCAN_POL;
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
    pass_end = scan_inject && (cms_ptr_r == CMS_LAST);

    cms_ptr_nxt = cms_ptr_r;
    if (scan_inject) begin
      cms_ptr_nxt = (cms_ptr_r == CMS_LAST) ? '0 : cms_ptr_r + CMS_IDX_W'(1);
    end

    pol_ptr_nxt = pol_ptr_r;
    if (scan_pol) begin
      pol_ptr_nxt = (pol_ptr_r == POL_LAST) ? '0 : pol_ptr_r + POL_SET_W'(1);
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
    o_ctx.ms = ms;
    o_ctx.now = now_r;
    o_ctx.epoch = epoch[STAMP_BITS-1:0];
    o_ctx.sweep_pos = cms_ptr_r;
    o_ctx.cur_pass_old = cur_pass_old;
    o_ctx.prev_pass_old = prev_pass_old;

    if (init_inject) begin
      o_ctx.kind = ITEM_INIT;
      o_ctx.scan_pol = init_pol;
      o_ctx.maint_index = init_count_r[CMS_IDX_W-1:0];
      o_ctx.maint_set = init_set;
    end else if (sw_inject) begin
      o_ctx.kind = ITEM_SW;
    end else if (scan_inject) begin
      o_ctx.kind = ITEM_SCAN;
      o_ctx.scan_pol = scan_pol;
      o_ctx.maint_index = cms_ptr_r;
      o_ctx.maint_set = pol_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r <= 1'b0;
      started_r <= 1'b0;
      now_r <= '0;
      scan_timer_r <= '0;
      scan_due_r <= '0;
      scan_recent_r <= '0;
      worst_r <= '0;
      cms_ptr_r <= '0;
      pol_ptr_r <= '0;
      cur_age_r <= '0;
      prev_age_r <= '0;
    end else begin
      init_count_r <= init_count_nxt;
      init_done_r <= init_done_nxt;
      started_r <= 1'b1;
      now_r <= now_nxt;
      scan_timer_r <= scan_timer_nxt;
      scan_due_r <= scan_due_nxt;
      scan_recent_r <= scan_recent_nxt;
      worst_r <= worst_nxt;
      cms_ptr_r <= cms_ptr_nxt;
      pol_ptr_r <= pol_ptr_nxt;
      cur_age_r <= cur_age_nxt;
      prev_age_r <= prev_age_nxt;
    end
  end

  // the offset is loaded in the first cycle after every reset, so it needs no reset of its own
  always_ff @(posedge i_clk) begin
    if (now_jump) begin
      now_offset_r <= now_offset_nxt;
    end
  end

  assign o_init_done = init_done_r;
  assign o_inject = init_inject || sw_inject || scan_inject;
  assign o_sw_take = sw_inject;
  assign o_ms_tick = ms_tick;
  assign o_window_end = window_end;
  assign o_ms = ms;
  assign o_epoch = epoch;
  assign o_scan_wait = (scan_due_r != '0) && !scan_inject;
  assign o_time_step = time_step;
  assign o_overdue = prev_pass_old || (cur_pass_old && (cms_ptr_r != '0));

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // pass ages
  a_prev_pass_older :
  assert property (prev_age_r >= cur_age_r);

  // arbitration
  a_controls_known :
  assert property (!$isunknown({i_hdr_accept, i_sw_pending, i_mode_flip, i_time_ns}));
  a_no_inject_on_header :
  assert property (!(o_inject && i_hdr_accept));
  a_no_header_before_init :
  assert property (!(i_hdr_accept && !init_done_r));
  a_one_maint_kind :
  assert property ($onehot0({init_inject, sw_inject, scan_inject}));
  a_mode_flip_on_tick :
  assert property (i_mode_flip |-> ms_tick);
  a_sw_take_pending :
  assert property (o_sw_take |-> i_sw_pending);
  a_scan_gap :
  assert property (scan_inject |=> !scan_inject ##1 !scan_inject ##1 !scan_inject);
  a_scan_pol_room :
  assert property (scan_pol |-> (room_used + ROOM_W'(WORST_SCAN_POL)) <= ROOM_LIMIT);
  a_sw_room :
  assert property (sw_inject |-> (room_used + ROOM_W'(WORST_SW)) <= ROOM_LIMIT);

  // time base
  a_window_in_tick :
  assert property (window_end |-> ms_tick);
  a_tick_not_step :
  assert property (!(ms_tick && time_step));
  a_now_known :
  assert property (!$isunknown(now_r));
  a_now_follows_bus :
  assert property (started_r && !time_step |=> now_r == $past(
      now_r
  ) + ($past(
      i_time_ns
  ) - $past(
      i_time_ns, 2
  )));
  a_now_steps_fixed :
  assert property (started_r && time_step |=> now_r == $past(now_r) + TIME_BITS'(CLOCK_STEP_NS));
`endif

endmodule
