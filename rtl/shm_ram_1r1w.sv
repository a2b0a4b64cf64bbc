module shm_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 388,
    parameter bit LIVE_IN_FLOPS = 1'b1,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int READ_LATENCY = LIVE_IN_FLOPS ? 1 : 2
) (
    input  logic             i_clk,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data
);

  // read and write ordering
  // with LIVE_IN_FLOPS=1 a read issued in cycle c returns o_rd_data in cycle c+1. it sees every
  // write issued up to cycle c-1 and no write issued in cycle c or later.
  // with LIVE_IN_FLOPS=0 the live bit is looked up in cycle c, the chosen copy is read in cycle
  // c+1 and o_rd_data is returned in cycle c+2. the read sees every write issued up to cycle c-1,
  // may or may not see the write issued in cycle c, and never sees a later write.
  // o_rd_data is valid in that cycle only. reads and writes may be issued every cycle and may
  // meet on one row at any distance. flop-sized tables keep the same latency and ordering.
  // neither the rows nor the live bits are reset. a row is undefined until its first write.

  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_BITS_MAX;
  localparam int LIVE_BIT_W = (AW < 6) ? AW : 6;
  localparam int LIVE_WIDTH = 2 ** LIVE_BIT_W;
  localparam int LIVE_ROWS = 2 ** (AW - LIVE_BIT_W);
  localparam int LIVE_ROW_AW = (LIVE_ROWS > 1) ? $clog2(LIVE_ROWS) : 1;
  localparam int COPIES = 2;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
    end

    if (READ_LATENCY == 1) begin : g_one_cycle
      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_data_r <= mem[i_rd_addr];
        end
      end
    end else begin : g_two_cycle
      logic rd_en_r;
      logic [AW-1:0] rd_addr_r;

      // rd_en_r follows i_rd_en every cycle, so it needs no reset
      always_ff @(posedge i_clk) begin
        rd_en_r <= i_rd_en;
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_addr_r <= i_rd_addr;
        end
      end

      always_ff @(posedge i_clk) begin
        if (rd_en_r) begin
          rd_data_r <= mem[rd_addr_r];
        end
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_copies
    logic copy_rd_en;
    logic [AW-1:0] copy_rd_addr;
    logic copy_rd_sel;
    logic copy_wr_sel;
    logic [COPIES-1:0] copy_rd;
    logic [COPIES-1:0] copy_wr;
    logic [COPIES-1:0][WIDTH-1:0] copy_rd_data;
    logic out_sel_r;

    // the write takes the copy that is not being read, or copy 0
    assign copy_wr_sel = copy_rd_en && !copy_rd_sel;

    for (genvar k = 0; k < COPIES; k++) begin : g_copy
      logic [AW-1:0] addr;

      assign copy_rd[k] = copy_rd_en && (copy_rd_sel == 1'(k));
      assign copy_wr[k] = i_wr_en && (copy_wr_sel == 1'(k));
      assign addr = copy_wr[k] ? i_wr_addr : copy_rd_addr;

      shm_ram_1rw #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_copy (
          .i_clk  (i_clk),
          .i_ce   (copy_rd[k] || copy_wr[k]),
          .i_we   (copy_wr[k]),
          .i_addr (addr),
          .i_wdata(i_wr_data),
          .o_rdata(copy_rd_data[k])
      );
    end

    always_ff @(posedge i_clk) begin
      if (copy_rd_en) begin
        out_sel_r <= copy_rd_sel;
      end
    end

    assign o_rd_data = copy_rd_data[out_sel_r];

    // live copy per row
    if (LIVE_IN_FLOPS) begin : g_live_flops
      logic [DEPTH-1:0] live_r;

      assign copy_rd_en   = i_rd_en;
      assign copy_rd_addr = i_rd_addr;
      assign copy_rd_sel  = live_r[i_rd_addr];

      always_ff @(posedge i_clk) begin
        if (i_wr_en) begin
          live_r[i_wr_addr] <= copy_wr_sel;
        end
      end

    end else begin : g_live_table
      logic rd_en_r;
      logic [AW-1:0] rd_addr_r;
      logic [LIVE_ROW_AW-1:0] live_rd_row;
      logic [LIVE_ROW_AW-1:0] live_wr_row;
      logic [LIVE_WIDTH-1:0] live_row;

      // 64 live bits per row of the table
      if (LIVE_ROWS > 1) begin : g_rows
        assign live_rd_row = i_rd_addr[AW-1:LIVE_BIT_W];
        assign live_wr_row = i_wr_addr[AW-1:LIVE_BIT_W];
      end else begin : g_one_row
        assign live_rd_row = '0;
        assign live_wr_row = '0;
      end

      shm_rf_1r1w #(
          .DEPTH(LIVE_ROWS),
          .WIDTH(LIVE_WIDTH)
      ) u_live (
          .i_clk    (i_clk),
          .i_rd_en  (i_rd_en),
          .i_rd_addr(live_rd_row),
          .o_rd_data(live_row),
          .i_wr_en  (i_wr_en),
          .i_wr_addr(live_wr_row),
          .i_wr_data({LIVE_WIDTH{copy_wr_sel}}),
          .i_wr_mask(LIVE_WIDTH'(1) << i_wr_addr[LIVE_BIT_W-1:0])
      );

      // rd_en_r follows i_rd_en every cycle, so it needs no reset
      always_ff @(posedge i_clk) begin
        rd_en_r <= i_rd_en;
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_addr_r <= i_rd_addr;
        end
      end

      assign copy_rd_en   = rd_en_r;
      assign copy_rd_addr = rd_addr_r;
      assign copy_rd_sel  = live_row[rd_addr_r[LIVE_BIT_W-1:0]];
    end
  end

`ifndef SYNTHESIS
  a_rd_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_rd_en));
  a_wr_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_wr_en));
  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));
  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));

  if (DEPTH < 2 ** AW) begin : g_range_checks
    a_rd_addr_range :
    assert property (@(posedge i_clk) i_rd_en |-> (i_rd_addr <= AW'(DEPTH - 1)));
    a_wr_addr_range :
    assert property (@(posedge i_clk) i_wr_en |-> (i_wr_addr <= AW'(DEPTH - 1)));
  end

  if (!USE_FLOPS) begin : g_copy_checks
    for (genvar k = 0; k < COPIES; k++) begin : g_copy
      a_copy_one_access :
      assert property (@(posedge i_clk) !(g_copies.copy_rd[k] && g_copies.copy_wr[k]));
    end
  end
`endif

endmodule
