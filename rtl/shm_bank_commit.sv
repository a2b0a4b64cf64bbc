module shm_bank_commit #(
    parameter  int               WIDTH = 1,
    parameter  logic [WIDTH-1:0] RESET = '0,
    localparam int               BANKS = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_stage,
    input  logic [WIDTH-1:0]            i_stage_data,
    input  logic                        i_apply_ok,
    output logic                        o_pending,
    output logic                        o_apply,
    output logic [WIDTH-1:0]            o_staged,
    output logic                        o_sel,
    output logic [BANKS-1:0][WIDTH-1:0] o_bank
);

  logic                        pending_r;
  logic                        pending_nxt;
  logic                        apply;
  logic                        sel_r;
  logic [WIDTH-1:0]            staged_r;
  logic [BANKS-1:0][WIDTH-1:0] bank_r;

  // pending stage
  assign apply = pending_r && i_apply_ok;
  assign pending_nxt = (pending_r && !apply) || i_stage;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      sel_r <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
      sel_r <= sel_r ^ apply;
    end
  end

  // a stage loaded in an apply cycle is kept for the next apply, after the older stage is applied
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r <= RESET;
    end else if (i_stage) begin
      staged_r <= i_stage_data;
    end
  end

  // only the copy that is not selected is written
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_r[b] <= RESET;
      end else if (apply && (sel_r != 1'(b))) begin
        bank_r[b] <= staged_r;
      end
    end
  end

  assign o_pending = pending_r;
  assign o_apply = apply;
  assign o_staged = staged_r;
  assign o_sel = sel_r;
  assign o_bank = bank_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    a_selected_bank_fixed :
    assert property (o_sel == 1'(b) |=> $stable(o_bank[b]));
  end
  a_flip_needs_pending :
  assert property (!o_pending |=> $stable(o_sel));
  a_banks_fixed_without_apply :
  assert property (!o_apply |=> $stable(o_bank));
  a_apply_clears_pending :
  assert property (o_apply && !i_stage |=> !o_pending);
`endif

endmodule
