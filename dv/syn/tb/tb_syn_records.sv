module tb_syn_records
  import shm_syn_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_event_valid,
    input logic               i_event_ready,
    input logic [EVENT_W-1:0] i_event
);
  localparam logic [ADDR_W-1:0] MAPPED_MASK = {{80{1'b1}}, 16'hffff, 32'h0};
  localparam logic [ADDR_W-1:0] MAPPED = {80'h0, 16'hffff, 32'h0};

  /* verilator lint_off UNUSEDSIGNAL */  // any value and time are allowed
  record_t record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [SUB_W-1:0] subtable;
  logic    [SET_W-1:0] set;
  logic    [WAY_W-1:0] way;
  logic    take;
  logic    is_insert;
  logic    is_release;
  logic    is_overflow;
  logic    kept_up;
  logic    in_range;
  logic    zero_fields;
  logic    mapped_ok;
  logic    kind_cause_ok;
  logic    state_ok;
  logic    taken[SUBTABLES][SETS][WAYS];
  logic    [FP_W-1:0] held_fp[SUBTABLES][SETS][WAYS];

  assign record = record_t'(i_event);
  assign subtable = record.subtable[SUB_W-1:0];
  assign set = record.set[SET_W-1:0];
  assign way = record.way[WAY_W-1:0];
  assign take = i_event_valid && i_event_ready;
  assign is_insert = record.kind == REC_INSERT;
  assign is_release = record.kind == REC_RELEASE;
  assign is_overflow = record.kind == REC_OVERFLOW;

  assign kind_cause_ok = (is_insert && record.cause <= CAUSE_INS_SOFTWARE) ||
      (is_release && record.cause < 4'(REL_CAUSES)) || (is_overflow && record.cause == CAUSE_OVF_FULL);
  assign in_range = int'(record.subtable) < SUBTABLES && int'(record.way) < WAYS &&
      int'(record.set) < SETS;
  assign zero_fields = record.reserved == '0 && !record.state.reserved &&
      (!is_release || (record.tuple == '0 && !record.state.ipv4)) &&
      (!is_overflow || (record.subtable == '0 && record.way == '0 && record.set == '0 &&
      record.fp == '0 && record.expiry == '0 && record.state == rec_state_t'({1'b0, record.state.ipv4,
      6'b0}))) && (is_overflow || record.fp[63:FP_W] == '0);
  assign state_ok = is_overflow || (record.state.valid && record.state.phase != 2'd3 &&
      (!is_insert || record.cause != CAUSE_INS_COOKIE || (record.state.phase == PHASE_OPENING &&
      !record.state.learned)) && (!is_insert || record.cause != CAUSE_INS_LEARNED ||
      (record.state.phase == PHASE_OPEN && record.state.learned)) && (!is_insert ||
      record.cause != CAUSE_INS_SOFTWARE || record.state.phase == PHASE_OPEN));
  assign mapped_ok = is_release || !record.state.ipv4 ||
      ((record.tuple.client_addr & MAPPED_MASK) == MAPPED &&
      (record.tuple.server_addr & MAPPED_MASK) == MAPPED);

  // pairing holds only while the collector has taken every record since the reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_up <= 1'b1;
      for (int t = 0; t < SUBTABLES; t++) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) taken[t][s][w] <= 1'b0;
        end
      end
    end else begin
      if (i_event_valid && !i_event_ready) kept_up <= 1'b0;
      if (take && in_range && is_insert) begin
        taken[subtable][set][way]   <= 1'b1;
        held_fp[subtable][set][way] <= record.fp[FP_W-1:0];
      end
      if (take && in_range && is_release) taken[subtable][set][way] <= 1'b0;
    end
  end

  record_kind_and_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> kind_cause_ok);

  record_place_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> in_range);

  record_zero_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> zero_fields);

  record_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_ok);

  record_ipv4_tuple_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> mapped_ok);

  insert_into_free_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && kept_up && in_range && is_insert |-> !taken[subtable][set][way]);

  release_of_inserted_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && kept_up && in_range && is_release |->
      taken[subtable][set][way] &&
      held_fp[subtable][set][way] == record.fp[FP_W-1:0]);
endmodule

bind shm_syn_top tb_syn_records u_records (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_event_valid(o_m_axis_event_tvalid),
    .i_event_ready(i_m_axis_event_tready),
    .i_event      (o_m_axis_event_tdata)
);
