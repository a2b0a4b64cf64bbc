module shm_age
  import shm_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [         TIME_BITS-1:0] i_time_ns,
    input  logic                               i_hdr_accept,
    input  logic      [    WINDOW_MS_BITS-1:0] i_window_ms,
    input  logic      [SCAN_INTERVAL_BITS-1:0] i_scan_interval,
    input  logic                               i_mode_armed,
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

  // windows and event room
  localparam int WINDOW_W = $bits(i_window_ms);
  localparam int EPOCH_W = $bits(o_epoch);
  localparam int EVT_STAGE = 9;

  logic [INIT_COUNT_W-1:0] init_count_r;
  logic [INIT_COUNT_W-1:0] init_count_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic init_inject;
  logic init_bl;

  logic time_step;
  logic ms_tick;
  logic mode_flip;
  logic window_end;
  logic [MS_BITS-1:0] ms_now;
  logic [EPOCH_W-1:0] epoch_now;

  logic sw_inject;
  logic scan_inject;
  logic scan_bl;

  logic [SK_SET_W-1:0] sk_ptr;
  logic [BL_SET_W-1:0] bl_ptr;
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
  assign mode_flip = i_mode_armed && ms_tick;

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
      .i_mode_flip (mode_flip),
      .o_ms_tick   (ms_tick),
      .o_time_step (time_step),
      .o_window_end(window_end),
      .o_ms        (ms_now),
      .o_epoch     (epoch_now)
  );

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
      .o_scan_long    (scan_bl),
      .o_scan_wait    (o_scan_wait)
  );

  // sweep pointers and pass ages
  shm_sweep #(
      .SETS      (SK_SETS),
      .TABLE_SETS(BL_SETS),
      .AGE_W     (STAMP_BITS),
      .AGE_LIMIT (STAMP_AGE_LIMIT)
  ) u_sweep (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done_r),
      .i_scan         (scan_inject),
      .i_scan_long    (scan_bl),
      .i_window_end   (window_end),
      .o_sweep_pos    (sk_ptr),
      .o_table_pos    (bl_ptr),
      .o_cur_pass_old (cur_pass_old),
      .o_prev_pass_old(prev_pass_old),
      .o_overdue      (o_overdue)
  );

  // item context
  always_comb begin
    o_ctx = '0;
    o_ctx.kind = ITEM_HDR;
    o_ctx.ms = ms_now;
    o_ctx.epoch = epoch_now[STAMP_BITS-1:0];
    o_ctx.sweep_pos = sk_ptr;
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
      o_ctx.maint_sk_set = sk_ptr;
      o_ctx.maint_bl_set = bl_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r  <= 1'b0;
    end else begin
      init_count_r <= init_count_nxt;
      init_done_r  <= init_done_nxt;
    end
  end

  assign o_init_done = init_done_r;
  assign o_inject = init_inject || sw_inject || scan_inject;
  assign o_sw_take = sw_inject;
  assign o_ms_tick = ms_tick;
  assign o_window_end = window_end;
  assign o_ms = ms_now;
  assign o_epoch = epoch_now;
  assign o_time_step = time_step;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // control inputs known
  a_controls_known :
  assert property (!$isunknown({i_hdr_accept, i_sw_pending}));
  a_no_inject_on_header :
  assert property (!(o_inject && i_hdr_accept));
  a_no_header_before_init :
  assert property (!(i_hdr_accept && !init_done_r));
`endif

endmodule
