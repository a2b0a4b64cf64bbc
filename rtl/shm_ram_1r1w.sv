module shm_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 388,
    parameter bit LIVE_IN_FLOPS = 1'b1,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int READ_LATENCY = LIVE_IN_FLOPS ? 1 : 3
) (
    input  logic             i_clk,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    /* verilator lint_off UNUSEDSIGNAL */  // only LIVE_IN_FLOPS=0 gates its copy read
    input  logic             i_rd_access,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data
);

  // read and write ordering
  // with LIVE_IN_FLOPS=1 a read issued in cycle c returns o_rd_data in cycle c+1. it sees every
  // write issued up to cycle c-1 and no write issued in cycle c or later. i_rd_access is unused.
  // with LIVE_IN_FLOPS=0 a read is looked up in cycle c (i_rd_en, i_rd_addr), its copy select is
  // registered at the end of cycle c+1, and the copy is read in cycle c+2 only if i_rd_access is
  // high then. i_rd_access may be high only two cycles after a lookup. o_rd_data is returned in
  // cycle c+3. the read sees every write issued up to cycle c-1, may or may not see writes issued
  // in cycles c and c+1, and never sees a write issued in cycle c+2 or later. this holds because
  // the looked-up copy has the newest row as of cycle c-1, a copy only ever takes newer rows, and
  // the write of cycle c+2 goes to the other copy.
  // o_rd_data is valid in its return cycle only. reads and writes may be issued every cycle and
  // may meet on one row at any distance. flop-sized tables keep the same latency and ordering.
  // neither the rows nor the live bits are reset. a row is undefined until its first write.

  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_BITS_MAX;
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
    end else begin : g_three_cycle
      logic lookup_en_r;
      logic select_en_r;
      logic [AW-1:0] lookup_addr_r;
      logic [AW-1:0] select_addr_r;

      // the enables follow i_rd_en every cycle, so they need no reset
      always_ff @(posedge i_clk) begin
        lookup_en_r <= i_rd_en;
        select_en_r <= lookup_en_r;
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          lookup_addr_r <= i_rd_addr;
        end
      end

      always_ff @(posedge i_clk) begin
        if (lookup_en_r) begin
          select_addr_r <= lookup_addr_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (select_en_r && i_rd_access) begin
          rd_data_r <= mem[select_addr_r];
        end
      end
    end

    assign o_rd_data = rd_data_r;

  end else if (LIVE_IN_FLOPS) begin : g_copies
    logic [DEPTH-1:0] live_r;
    logic copy_rd_sel;
    logic copy_wr_sel;
    logic [COPIES-1:0] copy_rd;
    logic [COPIES-1:0] copy_wr;
    logic [COPIES-1:0][WIDTH-1:0] copy_rd_data;
    logic out_sel_r;

    // the write takes the copy that is not being read, or copy 0
    assign copy_rd_sel = live_r[i_rd_addr];
    assign copy_wr_sel = i_rd_en && !copy_rd_sel;

    for (genvar k = 0; k < COPIES; k++) begin : g_copy
      logic [AW-1:0] addr;

      assign copy_rd[k] = i_rd_en && (copy_rd_sel == 1'(k));
      assign copy_wr[k] = i_wr_en && (copy_wr_sel == 1'(k));
      assign addr = copy_wr[k] ? i_wr_addr : i_rd_addr;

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
      if (i_wr_en) begin
        live_r[i_wr_addr] <= copy_wr_sel;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        out_sel_r <= copy_rd_sel;
      end
    end

    assign o_rd_data = copy_rd_data[out_sel_r];

  end else begin : g_banks
    // one bank per macro depth of shm_ram_1rw, each bank and copy with its own select and
    // address flops
    localparam int MACRO_AW = (DEPTH >= 2048) ? 11 : 8;
    localparam int BANK_AW = (AW < MACRO_AW) ? AW : MACRO_AW;
    localparam int BANKS = 2 ** (AW - BANK_AW);
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int LIVE_BIT_W = (AW < 6) ? AW : 6;
    localparam int LIVE_WIDTH = 2 ** LIVE_BIT_W;
    localparam int LIVE_ROWS = 2 ** (AW - LIVE_BIT_W);
    localparam int LIVE_ROW_AW = (LIVE_ROWS > 1) ? $clog2(LIVE_ROWS) : 1;

    logic lookup_en_r;
    logic [AW-1:0] lookup_addr_r;
    logic [LIVE_ROW_AW-1:0] live_rd_row;
    logic [LIVE_ROW_AW-1:0] live_wr_row;
    logic [LIVE_WIDTH-1:0] live_row;
    logic live_sel;
    logic [BANK_W-1:0] lookup_bank;
    logic [BANK_W-1:0] wr_bank;
    logic [BANKS-1:0] bank_wr_copy;
    logic wr_copy;
    logic [LIVE_WIDTH-1:0] live_mask;
    logic select_en_r;
    logic select_copy_r;
    logic [BANK_W-1:0] select_bank_r;
    logic out_copy_r;
    logic [BANK_W-1:0] out_bank_r;
    logic [BANKS-1:0][COPIES-1:0][WIDTH-1:0] copy_rd_data;
    logic [BANKS-1:0][COPIES-1:0] copy_rd;
    logic [BANKS-1:0][COPIES-1:0] copy_wr;

    if (DEPTH != 2 ** AW) begin : g_depth_check
      $error("shm_ram_1r1w with a live table needs a power-of-two depth");
    end

    // lookup
    if (LIVE_ROWS > 1) begin : g_live_rows
      assign live_rd_row = i_rd_addr[AW-1:LIVE_BIT_W];
      assign live_wr_row = i_wr_addr[AW-1:LIVE_BIT_W];
    end else begin : g_live_row
      assign live_rd_row = '0;
      assign live_wr_row = '0;
    end

    if (BANKS > 1) begin : g_bank_index
      assign lookup_bank = lookup_addr_r[AW-1:BANK_AW];
      assign wr_bank = i_wr_addr[AW-1:BANK_AW];
    end else begin : g_one_bank
      assign lookup_bank = '0;
      assign wr_bank = '0;
    end

    // the data is masked too, so no single gate drives every data pin of the register file
    assign live_mask = LIVE_WIDTH'(1) << i_wr_addr[LIVE_BIT_W-1:0];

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
        .i_wr_data({LIVE_WIDTH{wr_copy}} & live_mask),
        .i_wr_mask(live_mask)
    );

    // the enables follow i_rd_en every cycle, so they need no reset
    always_ff @(posedge i_clk) begin
      lookup_en_r <= i_rd_en;
      select_en_r <= lookup_en_r;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        lookup_addr_r <= i_rd_addr;
      end
    end

    // copy select
    assign live_sel = live_row[lookup_addr_r[LIVE_BIT_W-1:0]];

    always_ff @(posedge i_clk) begin
      if (lookup_en_r) begin
        select_copy_r <= live_sel;
        select_bank_r <= lookup_bank;
      end
    end

    // a write to bank b takes copy 1 only while copy 0 of bank b is being read
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar k = 0; k < COPIES; k++) begin : g_copy
        logic pick_nxt;
        logic pick_r;
        logic [BANK_AW-1:0] addr_r;
        logic [BANK_AW-1:0] addr;

        // each flop decodes its own bank and copy, so synthesis cannot merge the replicas
        assign pick_nxt = lookup_en_r && (lookup_bank == BANK_W'(b)) && (live_sel == 1'(k));

        always_ff @(posedge i_clk) begin
          pick_r <= pick_nxt;
        end

        always_ff @(posedge i_clk) begin
          if (pick_nxt) begin
            addr_r <= lookup_addr_r[BANK_AW-1:0];
          end
        end

        if (k == 0) begin : g_steer
          assign bank_wr_copy[b] = pick_r;
        end

        assign copy_rd[b][k] = pick_r && i_rd_access;
        assign addr = copy_wr[b][k] ? i_wr_addr[BANK_AW-1:0] : addr_r;

        shm_ram_1rw #(
            .DEPTH(2 ** BANK_AW),
            .WIDTH(WIDTH)
        ) u_copy (
            .i_clk  (i_clk),
            .i_ce   (copy_rd[b][k] || copy_wr[b][k]),
            .i_we   (copy_wr[b][k]),
            .i_addr (addr),
            .i_wdata(i_wr_data),
            .o_rdata(copy_rd_data[b][k])
        );
      end

      assign copy_wr[b][0] = i_wr_en && (wr_bank == BANK_W'(b)) && !bank_wr_copy[b];
      assign copy_wr[b][1] = i_wr_en && (wr_bank == BANK_W'(b)) && bank_wr_copy[b];
    end

    assign wr_copy = bank_wr_copy[wr_bank];

    // read data
    always_ff @(posedge i_clk) begin
      if (select_en_r && i_rd_access) begin
        out_copy_r <= select_copy_r;
        out_bank_r <= select_bank_r;
      end
    end

    assign o_rd_data = copy_rd_data[out_bank_r][out_copy_r];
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

  if (!LIVE_IN_FLOPS) begin : g_access_checks
    a_access_known :
    assert property (@(posedge i_clk) !$isunknown(i_rd_access));
  end

  if (!USE_FLOPS && LIVE_IN_FLOPS) begin : g_copy_checks
    for (genvar k = 0; k < COPIES; k++) begin : g_copy
      a_copy_one_access :
      assert property (@(posedge i_clk) !(g_copies.copy_rd[k] && g_copies.copy_wr[k]));
    end
  end

  // the select flops are not reset, so these checks start one cycle after power-up
  if (!USE_FLOPS && !LIVE_IN_FLOPS) begin : g_bank_checks
    a_one_read :
    assert property (@(posedge i_clk) 1'b1 |=> $onehot0(g_banks.copy_rd));
    a_read_write_apart :
    assert property (@(posedge i_clk) 1'b1 |=> ((g_banks.copy_rd & g_banks.copy_wr) == '0));
  end
`endif

endmodule
