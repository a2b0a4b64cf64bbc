module shm_rf_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic [WIDTH-1:0] i_wr_mask
);

  // from 4,096 bits a table goes to macros, of 64 rows for tables up to 64 rows and of 128 above
  localparam int MACRO_WIDTH = 64;
  localparam int SMALL_MACRO_DEPTH = 64;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) < (SMALL_MACRO_DEPTH * MACRO_WIDTH);
  localparam int MACRO_DEPTH = (DEPTH <= SMALL_MACRO_DEPTH) ? SMALL_MACRO_DEPTH : 128;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int TILE_WIDTH = COLUMNS * MACRO_WIDTH;

  // a read of the row being written returns the old row in both forms
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros
    logic [BANK_W-1:0] rd_bank;
    logic [BANK_W-1:0] wr_bank;
    logic [MACRO_AW-1:0] macro_rd_addr;
    logic [MACRO_AW-1:0] macro_wr_addr;
    logic [TILE_WIDTH-1:0] wr_data_tile;
    logic [TILE_WIDTH-1:0] wr_mask_tile;
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits above WIDTH in the last column are never read
    logic [BANKS-1:0][TILE_WIDTH-1:0] rd_data_tile;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BANK_W-1:0] rd_bank_r;

    // bank from the upper address bits
    if (BANKS > 1) begin : g_banked
      assign rd_bank = i_rd_addr[AW-1:MACRO_AW];
      assign wr_bank = i_wr_addr[AW-1:MACRO_AW];
    end else begin : g_single
      assign rd_bank = '0;
      assign wr_bank = '0;
    end

    assign macro_rd_addr = MACRO_AW'(i_rd_addr);
    assign macro_wr_addr = MACRO_AW'(i_wr_addr);
    assign wr_data_tile  = TILE_WIDTH'(i_wr_data);
    assign wr_mask_tile  = TILE_WIDTH'(i_wr_mask);

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_ren;
      logic bank_wen;

      assign bank_ren = i_rd_en && (rd_bank == BANK_W'(b));
      assign bank_wen = i_wr_en && (wr_bank == BANK_W'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == SMALL_MACRO_DEPTH) begin : g_small
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd_data_tile[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (bank_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_tile[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask_tile[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_large
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd_data_tile[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (bank_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_tile[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask_tile[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // read bank select
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_bank_r <= rd_bank;
      end
    end

    assign o_rd_data = rd_data_tile[rd_bank_r][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  a_rd_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_rd_en));
  a_wr_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_wr_en));
  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));
  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown({i_wr_addr, i_wr_mask}));

  if (DEPTH < 2 ** AW) begin : g_range_checks
    a_rd_addr_range :
    assert property (@(posedge i_clk) i_rd_en |-> (i_rd_addr <= AW'(DEPTH - 1)));
    a_wr_addr_range :
    assert property (@(posedge i_clk) i_wr_en |-> (i_wr_addr <= AW'(DEPTH - 1)));
  end
`endif

endmodule
