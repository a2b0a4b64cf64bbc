module shm_syn_cfg_count
  import shm_syn_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // commit stage results at S21
    input  logic                                        i_verdict_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // counters read the action, reason, row and mode
    input  decision_t                                   i_decision,
    input  item_info_t                                  i_info,
    input  record_t    [RECS_PER_ITEM-1:0]              i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [RECS_PER_ITEM-1:0]              i_rec_valid,
    input  logic                                        i_refused,
    input  logic                                        i_occupancy_inc,
    input  logic       [          WAY_W:0]              i_occupancy_dec,
    // status from the age unit and the event FIFO
    input  logic                                        i_hdr_accept,
    input  logic                                        i_time_step,
    input  logic                                        i_scan_wait,
    input  logic       [   EVT_LOST_W-1:0]              i_evt_lost,
    // counts
    output logic       [     COUNTERS-1:0][COUNT_W-1:0] o_counter,
    output logic       [   REL_CAUSES-1:0][COUNT_W-1:0] o_release,
    output logic       [DROP_COUNTERS-1:0][COUNT_W-1:0] o_drop,
    output logic       [        OCC_W-1:0]              o_occupancy
);

  localparam int ADD_W = $clog2(RECS_PER_ITEM + 1);

  // counters in address order
  localparam int CNT_HEADERS = 0;
  localparam int CNT_COOKIES_SENT = 1;
  localparam int CNT_COOKIES_VALID = 2;
  localparam int CNT_COOKIES_FAILED = 3;
  localparam int CNT_REFUSED = 4;
  localparam int CNT_OPENED = 5;
  localparam int CNT_ESTABLISHED = 6;
  localparam int CNT_LEARNED = 7;
  localparam int CNT_EVT_LOSS = 8;
  localparam int CNT_TIME_STEP = 9;
  localparam int CNT_SCAN_WAIT = 10;

  localparam reason_e [DROP_COUNTERS-1:0] DROP_REASONS = {
    RSN_CLIENT_RESET,
    RSN_OPENING,
    RSN_INVALID,
    RSN_NO_FLOW,
    RSN_BAD_COOKIE,
    RSN_TABLE_FULL,
    RSN_SPOOFED
  };

  logic                                  cookie_failed;
  logic [     COUNTERS-1:0][  ADD_W-1:0] counter_add;
  logic [     COUNTERS-1:0][COUNT_W-1:0] counter_r;
  logic [   REL_CAUSES-1:0][  ADD_W-1:0] release_add;
  logic [   REL_CAUSES-1:0][COUNT_W-1:0] release_r;
  logic [DROP_COUNTERS-1:0]              drop_add;
  logic [DROP_COUNTERS-1:0][COUNT_W-1:0] drop_r;
  logic [        OCC_W-1:0]              occupancy_r;

  // counter increments
  assign cookie_failed = (i_decision.reason == RSN_BAD_COOKIE) ||
      (i_decision.reason == RSN_GRACE_PASS) ||
      ((i_decision.reason == RSN_OPENING) && (i_info.row == ROW_IN_ACK) &&
       (i_info.mode == MODE_PROTECT));

  always_comb begin
    counter_add = '0;
    counter_add[CNT_HEADERS] = ADD_W'(i_hdr_accept);
    counter_add[CNT_COOKIES_SENT] = ADD_W'(i_verdict_valid && (i_decision.action == ACT_SYNACK));
    counter_add[CNT_COOKIES_VALID] = ADD_W'(i_verdict_valid &&
                                            ((i_decision.reason == RSN_COOKIE_VALID) ||
                                             (i_decision.reason == RSN_OPEN_AGAIN) ||
                                             (i_decision.reason == RSN_REUSED) ||
                                             (i_decision.reason == RSN_TABLE_FULL)));
    counter_add[CNT_COOKIES_FAILED] = ADD_W'(i_verdict_valid && cookie_failed);
    counter_add[CNT_REFUSED] = ADD_W'(i_refused);
    counter_add[CNT_OPENED] = ADD_W'(i_verdict_valid && (i_decision.action == ACT_OPEN));
    counter_add[CNT_ESTABLISHED] = ADD_W'(i_verdict_valid &&
                                          (i_decision.reason == RSN_ESTABLISHED));
    counter_add[CNT_EVT_LOSS] = ADD_W'(i_evt_lost);
    counter_add[CNT_TIME_STEP] = ADD_W'(i_time_step);
    counter_add[CNT_SCAN_WAIT] = ADD_W'(i_scan_wait);

    release_add = '0;
    for (int k = 0; k < RECS_PER_ITEM; k++) begin
      if (i_rec_valid[k] && (i_rec[k].kind == REC_INSERT) &&
          (i_rec[k].cause == CAUSE_INS_LEARNED)) begin
        counter_add[CNT_LEARNED] = counter_add[CNT_LEARNED] + ADD_W'(1);
      end
      for (int c = 0; c < REL_CAUSES; c++) begin
        if (i_rec_valid[k] && (i_rec[k].kind == REC_RELEASE) && (i_rec[k].cause == 4'(c))) begin
          release_add[c] = release_add[c] + ADD_W'(1);
        end
      end
    end

    for (int d = 0; d < DROP_COUNTERS; d++) begin
      drop_add[d] = i_verdict_valid && (i_decision.action == ACT_DROP) &&
          (i_decision.reason == DROP_REASONS[d]);
    end
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counter_r[c] <= '0;
      end else if (counter_add[c] != '0) begin
        counter_r[c] <= counter_r[c] + COUNT_W'(counter_add[c]);
      end
    end
  end

  for (genvar c = 0; c < REL_CAUSES; c++) begin : g_release
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        release_r[c] <= '0;
      end else if (release_add[c] != '0) begin
        release_r[c] <= release_r[c] + COUNT_W'(release_add[c]);
      end
    end
  end

  for (genvar d = 0; d < DROP_COUNTERS; d++) begin : g_drop
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        drop_r[d] <= '0;
      end else if (drop_add[d]) begin
        drop_r[d] <= drop_r[d] + COUNT_W'(1);
      end
    end
  end

  assign o_counter = counter_r;
  assign o_release = release_r;
  assign o_drop = drop_r;

  // occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else if ((WAY_W + 1)'(i_occupancy_inc) != i_occupancy_dec) begin
      occupancy_r <= occupancy_r + OCC_W'(i_occupancy_inc) - OCC_W'(i_occupancy_dec);
    end
  end

  assign o_occupancy = occupancy_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_occupancy_no_underflow :
  assert property (OCC_W'(i_occupancy_dec) <= occupancy_r + OCC_W'(i_occupancy_inc));
  a_occupancy_bounded :
  assert property (32'(occupancy_r) <= ENTRIES);
`endif

endmodule
