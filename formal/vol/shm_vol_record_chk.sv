module shm_vol_record_chk
  import shm_vol_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // starting table of a formal run, unused in simulation where reset empties it
    input  logic                                       i_load,
    input  logic     [     POL_SETS-1:0][POL_WAYS-1:0] i_load_valid,
    // policer writes and records at s9
    input  logic                                       i_wr_en,
    input  logic     [    POL_SET_W-1:0]               i_wr_set,
    /* verilator lint_off UNUSEDSIGNAL */  // only the valid bits of the row and some record fields
    input  pol_row_t                                   i_wr_row,
    input  record_t  [RECS_PER_ITEM-1:0]               i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [RECS_PER_ITEM-1:0]               i_rec_valid,
    // event stream
    input  logic     [   EVT_LOST_W-1:0]               i_lost,
    input  logic                                       i_evt_valid,
    input  logic                                       i_evt_ready,
    input  logic     [      EVENT_W-1:0]               i_evt_data,
    // every way has had one insert more than releases exactly while it holds an entry
    output logic                                       o_entry_ok,
    // at the output, an insert finds its way released and a release finds it inserted
    output logic                                       o_pair_ok
);

  localparam int TALLY_W = 2;

  typedef logic [POL_SETS-1:0][POL_WAYS-1:0] way_bits_t;
  typedef logic [POL_SETS-1:0][POL_WAYS-1:0][TALLY_W-1:0] way_counts_t;

  // records as they leave s9
  way_bits_t   held_r;
  way_bits_t   held_nxt;
  way_counts_t made_r;
  way_counts_t made_nxt;

  always_comb begin
    held_nxt = held_r;
    made_nxt = made_r;
    if (i_wr_en) begin
      for (int w = 0; w < POL_WAYS; w++) begin
        held_nxt[i_wr_set][w] = i_wr_row.way[w].valid;
      end
    end
    for (int i = 0; i < RECS_PER_ITEM; i++) begin
      if (i_rec_valid[i] && (i_rec[i].kind == REC_INSERT)) begin
        made_nxt[i_rec[i].set[POL_SET_W-1:0]][i_rec[i].way] += TALLY_W'(1);
      end
      if (i_rec_valid[i] && (i_rec[i].kind == REC_RELEASE)) begin
        made_nxt[i_rec[i].set[POL_SET_W-1:0]][i_rec[i].way] -= TALLY_W'(1);
      end
    end
    o_entry_ok = 1'b1;
    for (int s = 0; s < POL_SETS; s++) begin
      for (int w = 0; w < POL_WAYS; w++) begin
        o_entry_ok &= made_nxt[s][w] == TALLY_W'(held_nxt[s][w]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      made_r <= '0;
    end else if (i_load) begin
      held_r <= i_load_valid;
      for (int s = 0; s < POL_SETS; s++) begin
        for (int w = 0; w < POL_WAYS; w++) begin
          made_r[s][w] <= TALLY_W'(i_load_valid[s][w]);
        end
      end
    end else begin
      held_r <= held_nxt;
      made_r <= made_nxt;
    end
  end

  // records as they leave the event stream, checked until the first record is dropped
  /* verilator lint_off UNUSEDSIGNAL */  // only the kind, set and way are counted
  record_t out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic lost_r;
  way_bits_t open_r;
  logic [POL_SET_W-1:0] out_set;

  assign out = record_t'(i_evt_data);
  assign take = i_evt_valid && i_evt_ready;
  assign out_set = out.set[POL_SET_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
      open_r <= '0;
    end else begin
      if (i_load) begin
        open_r <= i_load_valid;
      end else if (take && (out.kind == REC_INSERT)) begin
        open_r[out_set][out.way] <= 1'b1;
      end else if (take && (out.kind == REC_RELEASE)) begin
        open_r[out_set][out.way] <= 1'b0;
      end
      lost_r <= lost_r || (i_lost != '0);
    end
  end

  assign o_pair_ok = lost_r || !take ||
      ((out.kind == REC_INSERT) && !open_r[out_set][out.way] &&
       (32'(out.set) < 32'(POL_SETS))) ||
      ((out.kind == REC_RELEASE) && open_r[out_set][out.way] &&
       (32'(out.set) < 32'(POL_SETS))) ||
      (out.kind == REC_OVERFLOW);

`ifndef SYNTHESIS
  p_record_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_entry_ok);
  p_record_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pair_ok);
`endif

endmodule
