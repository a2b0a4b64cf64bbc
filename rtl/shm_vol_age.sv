module shm_vol_age
  import shm_vol_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [         TIME_BITS-1:0] i_time_ns,
    input  logic                               i_hdr_accept,
    input  logic      [    WINDOW_MS_BITS-1:0] i_window_ms,
    input  logic      [SCAN_INTERVAL_BITS-1:0] i_scan_interval,
    input  logic                               i_mode_armed,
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

  // event room
  localparam int EVT_STAGE = 9;

  logic [INIT_COUNT_W-1:0] init_count_r;
  logic [INIT_COUNT_W-1:0] init_count_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic init_inject;
  logic init_pol;
  logic [POL_SET_W-1:0] init_set;

  logic time_step;
  logic ms_tick;
  logic mode_flip;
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

  logic sw_inject;
  logic scan_inject;
  logic scan_pol;

  logic [CMS_IDX_W-1:0] cms_ptr;
  logic [POL_SET_W-1:0] pol_ptr;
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
  assign mode_flip = i_mode_armed && ms_tick;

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
      .i_mode_flip (mode_flip),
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

  // scan schedule and slot arbitration
  shm_scan_sched #(
      .INTERVAL_W (SCAN_INTERVAL_BITS),
      .PENDING_MAX(SCAN_PENDING_MAX),
      .GAP        (SCAN_GAP),
      .COUNT_W    (EVT_COUNT_W),
      .STAGES     (EVT_STAGE),
      .RECS       (RECS_PER_ITEM),
      .ROOM_LIMIT (EFIFO_MAINT_LIMIT)
  ) u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done_r),
      .i_hdr_accept   (i_hdr_accept),
      .i_sw_pending   (i_sw_pending),
      .i_scan_interval(i_scan_interval),
      .i_evt_count    (i_evt_count),
      .o_sw_inject    (sw_inject),
      .o_scan_inject  (scan_inject),
      .o_scan_long    (scan_pol),
      .o_scan_wait    (o_scan_wait)
  );

  // sweep pointers and pass ages
  shm_sweep #(
      .SETS      (CMS_DEPTH),
      .TABLE_SETS(POL_SETS),
      .AGE_W     (STAMP_BITS),
      .AGE_LIMIT (STAMP_AGE_LIMIT),
      .AGE_MAX   (PASS_AGE_MAX)
  ) u_sweep (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done_r),
      .i_scan         (scan_inject),
      .i_scan_long    (scan_pol),
      .i_window_end   (window_end),
      .o_sweep_pos    (cms_ptr),
      .o_table_pos    (pol_ptr),
      .o_cur_pass_old (cur_pass_old),
      .o_prev_pass_old(prev_pass_old),
      .o_overdue      (o_overdue)
  );

  // item context
  always_comb begin
    o_ctx = '0;
    o_ctx.kind = ITEM_HDR;
    o_ctx.ms = ms;
    o_ctx.now = now_r;
    o_ctx.epoch = epoch[STAMP_BITS-1:0];
    o_ctx.sweep_pos = cms_ptr;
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
      o_ctx.maint_index = cms_ptr;
      o_ctx.maint_set = pol_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r <= 1'b0;
      started_r <= 1'b0;
      now_r <= '0;
    end else begin
      init_count_r <= init_count_nxt;
      init_done_r <= init_done_nxt;
      started_r <= 1'b1;
      now_r <= now_nxt;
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
  assign o_time_step = time_step;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // arbitration
  a_controls_known :
  assert property (!$isunknown({i_hdr_accept, i_sw_pending, i_mode_armed, i_time_ns}));
  a_no_inject_on_header :
  assert property (!(o_inject && i_hdr_accept));
  a_no_header_before_init :
  assert property (!(i_hdr_accept && !init_done_r));
  a_one_maint_kind :
  assert property ($onehot0({init_inject, sw_inject, scan_inject}));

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
