module shm_scan_sched #(
    parameter int INTERVAL_W = 12,
    parameter int PENDING_MAX = 15,
    parameter int GAP = 4,
    parameter int COUNT_W = 7,
    parameter int STAGES = 9,
    parameter int RECS = 4,
    parameter int HDR_RECS = 2,
    parameter int SW_RECS = 2,
    parameter int ROOM_LIMIT = 32,
    parameter bit SCAN_ROOM = 1'b0
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_init_done,
    input  logic                  i_hdr_accept,
    input  logic                  i_sw_pending,
    input  logic [INTERVAL_W-1:0] i_scan_interval,
    input  logic [   COUNT_W-1:0] i_evt_count,
    output logic                  o_sw_inject,
    output logic                  o_scan_inject,
    output logic                  o_scan_long,
    output logic                  o_scan_wait
);

  // scan schedule
  localparam int TIMER_W = INTERVAL_W;
  localparam int SCAN_DUE_W = $clog2(PENDING_MAX + 1);
  localparam logic [SCAN_DUE_W-1:0] SCAN_DUE_MAX = SCAN_DUE_W'(PENDING_MAX);
  localparam int SCAN_HISTORY = GAP - 1;

  // event room
  localparam int WORST_W = $clog2(RECS + 1);
  localparam logic [WORST_W-1:0] WORST_HDR = WORST_W'(HDR_RECS);
  localparam logic [WORST_W-1:0] WORST_SW = WORST_W'(SW_RECS);
  localparam logic [WORST_W-1:0] WORST_SCAN_LONG = WORST_W'(RECS);
  localparam int ROOM_W = $clog2(2 ** COUNT_W + (STAGES + 1) * RECS);
  localparam logic [ROOM_W-1:0] ROOM = ROOM_W'(ROOM_LIMIT);

  if (GAP < 3 || STAGES < 2 || HDR_RECS > RECS || SW_RECS > RECS) begin : g_param_check
    $error("shm_scan_sched: GAP must be at least 3, STAGES at least 2 and no item above RECS");
  end

  logic [TIMER_W-1:0] scan_timer_r;
  logic [TIMER_W-1:0] scan_timer_nxt;
  logic scan_fall_due;
  logic [SCAN_DUE_W-1:0] scan_due_r;
  logic [SCAN_DUE_W-1:0] scan_due_nxt;
  logic [SCAN_DUE_W:0] scan_due_sum;
  logic [SCAN_HISTORY-1:0] scan_recent_r;
  logic [SCAN_HISTORY-1:0] scan_recent_nxt;

  logic [STAGES-1:0][WORST_W-1:0] worst_r;
  logic [STAGES-1:0][WORST_W-1:0] worst_nxt;
  logic [WORST_W-1:0] worst_now;
  logic [ROOM_W-1:0] room_used;
  logic room_sw;
  logic room_scan_long;

  logic free_slot;
  logic sw_inject;
  logic scan_ready;
  logic scan_inject;
  logic scan_long;

  // scan timer
  always_comb begin
    scan_fall_due = i_init_done &&
      (({1'b0, scan_timer_r} + (TIMER_W + 1)'(1)) >= {1'b0, i_scan_interval});

    if (!i_init_done || scan_fall_due) begin
      scan_timer_nxt = '0;
    end else begin
      scan_timer_nxt = scan_timer_r + TIMER_W'(1);
    end
  end

  // event room
  always_comb begin
    room_used = ROOM_W'(i_evt_count);
    for (int k = 0; k < STAGES; k++) begin
      room_used = room_used + ROOM_W'(worst_r[k]);
    end

    room_sw = (room_used + ROOM_W'(WORST_SW)) <= ROOM;
    room_scan_long = (room_used + ROOM_W'(WORST_SCAN_LONG)) <= ROOM;
  end

  // slot arbitration
  // nothing is injected in a reset cycle, because the pipeline drops it
  // With SCAN_ROOM every scan op may release a whole set, so a due op waits for room instead
  // of running without its table part.
  always_comb begin
    free_slot   = i_rst_n && i_init_done && !i_hdr_accept;
    scan_ready  = (scan_due_r != '0) && (scan_recent_r == '0) && (!SCAN_ROOM || room_scan_long);
    sw_inject   = free_slot && i_sw_pending && room_sw;
    scan_inject = free_slot && !sw_inject && scan_ready;
    scan_long   = scan_inject && room_scan_long;

    worst_now   = '0;
    if (i_hdr_accept) begin
      worst_now = WORST_HDR;
    end else if (sw_inject) begin
      worst_now = WORST_SW;
    end else if (scan_long) begin
      worst_now = WORST_SCAN_LONG;
    end
    worst_nxt = {worst_r[STAGES-2:0], worst_now};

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_timer_r <= '0;
      scan_due_r <= '0;
      scan_recent_r <= '0;
      worst_r <= '0;
    end else begin
      scan_timer_r <= scan_timer_nxt;
      scan_due_r <= scan_due_nxt;
      scan_recent_r <= scan_recent_nxt;
      worst_r <= worst_nxt;
    end
  end

  assign o_sw_inject   = sw_inject;
  assign o_scan_inject = scan_inject;
  assign o_scan_long   = scan_long;
  assign o_scan_wait   = (scan_due_r != '0) && !scan_inject;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_sw_take_pending :
  assert property (sw_inject |-> i_sw_pending);
  a_scan_gap :
  assert property (scan_inject |=> !scan_inject [* SCAN_HISTORY]);
  a_scan_long_room :
  assert property (scan_long |-> (room_used + ROOM_W'(WORST_SCAN_LONG)) <= ROOM);
  a_sw_room :
  assert property (sw_inject |-> (room_used + ROOM_W'(WORST_SW)) <= ROOM);
`endif

endmodule
