module shm_sweep #(
    parameter int SETS = 8,
    parameter int TABLE_SETS = 4,
    parameter int AGE_W = 8,
    parameter int AGE_LIMIT = 128,
    parameter int AGE_MAX = 2 ** AGE_W - 1,
    localparam int SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int TABLE_SET_W = (TABLE_SETS > 1) ? $clog2(TABLE_SETS) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_done,
    input  logic                   i_scan,
    input  logic                   i_scan_long,
    input  logic                   i_window_end,
    output logic [      SET_W-1:0] o_sweep_pos,
    output logic [TABLE_SET_W-1:0] o_table_pos,
    output logic                   o_cur_pass_old,
    output logic                   o_prev_pass_old,
    output logic                   o_overdue
);

  localparam logic [SET_W-1:0] SET_LAST = SET_W'(SETS - 1);
  localparam logic [TABLE_SET_W-1:0] TABLE_LAST = TABLE_SET_W'(TABLE_SETS - 1);
  localparam logic [AGE_W-1:0] AGE_FULL = AGE_W'(AGE_MAX);
  localparam logic [AGE_W-1:0] AGE_OLD = AGE_W'(AGE_LIMIT);

  logic [SET_W-1:0] sweep_ptr_r;
  logic [SET_W-1:0] sweep_ptr_nxt;
  logic [TABLE_SET_W-1:0] table_ptr_r;
  logic [TABLE_SET_W-1:0] table_ptr_nxt;
  logic pass_end;
  logic [AGE_W-1:0] cur_age_r;
  logic [AGE_W-1:0] cur_age_nxt;
  logic [AGE_W-1:0] cur_age_counted;
  logic [AGE_W-1:0] prev_age_r;
  logic [AGE_W-1:0] prev_age_nxt;
  logic [AGE_W-1:0] prev_age_counted;
  logic cur_pass_old;
  logic prev_pass_old;

  // sweep pointers and pass ages
  always_comb begin
    pass_end = i_scan && (sweep_ptr_r == SET_LAST);

    sweep_ptr_nxt = sweep_ptr_r;
    if (i_scan) begin
      sweep_ptr_nxt = (sweep_ptr_r == SET_LAST) ? '0 : sweep_ptr_r + SET_W'(1);
    end

    table_ptr_nxt = table_ptr_r;
    if (i_scan_long) begin
      table_ptr_nxt = (table_ptr_r == TABLE_LAST) ? '0 : table_ptr_r + TABLE_SET_W'(1);
    end

    cur_age_counted = cur_age_r;
    if (i_window_end && (cur_age_r != AGE_FULL)) begin
      cur_age_counted = cur_age_r + AGE_W'(1);
    end

    prev_age_counted = prev_age_r;
    if (i_window_end && (prev_age_r != AGE_FULL)) begin
      prev_age_counted = prev_age_r + AGE_W'(1);
    end

    cur_age_nxt  = cur_age_counted;
    prev_age_nxt = prev_age_counted;
    if (!i_init_done) begin
      cur_age_nxt  = '0;
      prev_age_nxt = '0;
    end else if (pass_end) begin
      cur_age_nxt  = '0;
      prev_age_nxt = cur_age_counted;
    end

    cur_pass_old  = cur_age_r >= AGE_OLD;
    prev_pass_old = prev_age_r >= AGE_OLD;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_ptr_r <= '0;
      table_ptr_r <= '0;
      cur_age_r   <= '0;
      prev_age_r  <= '0;
    end else begin
      sweep_ptr_r <= sweep_ptr_nxt;
      table_ptr_r <= table_ptr_nxt;
      cur_age_r   <= cur_age_nxt;
      prev_age_r  <= prev_age_nxt;
    end
  end

  assign o_sweep_pos = sweep_ptr_r;
  assign o_table_pos = table_ptr_r;
  assign o_cur_pass_old = cur_pass_old;
  assign o_prev_pass_old = prev_pass_old;
  assign o_overdue = prev_pass_old || (cur_pass_old && (sweep_ptr_r != '0));

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // the previous pass began before the current one
  a_prev_pass_older :
  assert property (prev_age_r >= cur_age_r);
  a_long_scan_is_scan :
  assert property (i_scan_long |-> i_scan);
`endif

endmodule
