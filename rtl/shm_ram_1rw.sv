module shm_ram_1rw #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 388,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_ce,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_BITS_MAX;

  // fakeram7_2048x39 from 2048 rows up, fakeram7_256x256 below
  localparam bit USE_TALL = DEPTH >= 2048;
  localparam int MACRO_DEPTH = USE_TALL ? 2048 : 256;
  localparam int MACRO_WIDTH = USE_TALL ? 39 : 256;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int TILE_WIDTH = COLUMNS * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    logic [BANK_W-1:0] bank;
    logic [MACRO_AW-1:0] macro_addr;
    logic [TILE_WIDTH-1:0] wdata_tile;
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits above WIDTH in the last column are never read
    logic [BANKS-1:0][TILE_WIDTH-1:0] rdata_tile;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BANK_W-1:0] rd_bank_r;

    // bank from the upper address bits
    if (BANKS > 1) begin : g_banked
      assign bank = i_addr[AW-1:MACRO_AW];
    end else begin : g_single
      assign bank = '0;
    end

    assign macro_addr = MACRO_AW'(i_addr);
    assign wdata_tile = TILE_WIDTH'(i_wdata);

    // only the addressed bank is enabled
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_ce;

      assign bank_ce = i_ce && (bank == BANK_W'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (USE_TALL) begin : g_tall
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_tile[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_tile[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // read bank select
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        rd_bank_r <= bank;
      end
    end

    assign o_rdata = rdata_tile[rd_bank_r][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  a_ce_known :
  assert property (@(posedge i_clk) !$isunknown(i_ce));
  a_access_known :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}));

  if (DEPTH < 2 ** AW) begin : g_range_checks
    a_addr_range :
    assert property (@(posedge i_clk) i_ce |-> (i_addr <= AW'(DEPTH - 1)));
  end
`endif

endmodule
