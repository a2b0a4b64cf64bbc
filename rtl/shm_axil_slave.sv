module shm_axil_slave #(
    parameter  int ADDR_W = 12,
    parameter  int DATA_W = 32,
    localparam int STRB_W = DATA_W / 8,
    localparam int PROT_W = 3,
    localparam int RESP_W = 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // axi4-lite port
    input  logic              i_s_axi_awvalid,
    output logic              o_s_axi_awready,
    input  logic [ADDR_W-1:0] i_s_axi_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored
    input  logic [PROT_W-1:0] i_s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_s_axi_wvalid,
    output logic              o_s_axi_wready,
    input  logic [DATA_W-1:0] i_s_axi_wdata,
    input  logic [STRB_W-1:0] i_s_axi_wstrb,
    output logic              o_s_axi_bvalid,
    input  logic              i_s_axi_bready,
    output logic [RESP_W-1:0] o_s_axi_bresp,
    input  logic              i_s_axi_arvalid,
    output logic              o_s_axi_arready,
    input  logic [ADDR_W-1:0] i_s_axi_araddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored
    input  logic [PROT_W-1:0] i_s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_s_axi_rvalid,
    input  logic              i_s_axi_rready,
    output logic [DATA_W-1:0] o_s_axi_rdata,
    output logic [RESP_W-1:0] o_s_axi_rresp,
    // write request
    output logic              o_wr_req,
    output logic [ADDR_W-1:0] o_wr_addr,
    output logic [DATA_W-1:0] o_wr_data,
    output logic [STRB_W-1:0] o_wr_strb,
    input  logic              i_wr_error,
    // read request
    output logic              o_rd_req,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic [DATA_W-1:0] i_rd_data,
    input  logic              i_rd_error
);

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

  logic              write_take;
  logic              read_take;
  logic              bvalid_r;
  logic              bvalid_nxt;
  logic [RESP_W-1:0] bresp_r;
  logic              rvalid_r;
  logic              rvalid_nxt;
  logic [RESP_W-1:0] rresp_r;
  logic [DATA_W-1:0] rdata_r;

  // handshakes
  assign write_take = i_rst_n && i_s_axi_awvalid && i_s_axi_wvalid && !bvalid_r;
  assign read_take  = i_rst_n && i_s_axi_arvalid && !rvalid_r;
  assign bvalid_nxt = write_take || (bvalid_r && !i_s_axi_bready);
  assign rvalid_nxt = read_take || (rvalid_r && !i_s_axi_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      bvalid_r <= bvalid_nxt;
      rvalid_r <= rvalid_nxt;
    end
  end

  // responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bresp_r <= RESP_OKAY;
    end else if (write_take) begin
      bresp_r <= i_wr_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else if (read_take) begin
      rresp_r <= i_rd_error ? RESP_SLVERR : RESP_OKAY;
      rdata_r <= i_rd_error ? '0 : i_rd_data;
    end
  end

  // ready and valid are gated with the reset, because the response flops clear only at the edge
  assign o_s_axi_awready = write_take;
  assign o_s_axi_wready = write_take;
  assign o_s_axi_arready = read_take;
  assign o_s_axi_bvalid = bvalid_r && i_rst_n;
  assign o_s_axi_bresp = bresp_r;
  assign o_s_axi_rvalid = rvalid_r && i_rst_n;
  assign o_s_axi_rdata = rdata_r;
  assign o_s_axi_rresp = rresp_r;

  // requests to the register decode
  assign o_wr_req = write_take;
  assign o_wr_addr = i_s_axi_awaddr;
  assign o_wr_data = i_s_axi_wdata;
  assign o_wr_strb = i_s_axi_wstrb;
  assign o_rd_req = read_take;
  assign o_rd_addr = i_s_axi_araddr;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_write_ready_pair :
  assert property (o_s_axi_awready == o_s_axi_wready);
  a_write_needs_both :
  assert property (o_s_axi_awready |-> i_s_axi_awvalid && i_s_axi_wvalid);
  a_no_write_while_response :
  assert property (!(o_s_axi_awready && o_s_axi_bvalid));
  a_no_read_while_response :
  assert property (!(o_s_axi_arready && o_s_axi_rvalid));
  a_bvalid_after_write :
  assert property (o_s_axi_awready |=> o_s_axi_bvalid);
  a_bvalid_held :
  assert property (o_s_axi_bvalid && !i_s_axi_bready |=> o_s_axi_bvalid && $stable(o_s_axi_bresp));
  a_rvalid_after_read :
  assert property (o_s_axi_arready |=> o_s_axi_rvalid);
  a_rvalid_held :
  assert property (o_s_axi_rvalid && !i_s_axi_rready |=> o_s_axi_rvalid && $stable(
      o_s_axi_rdata
  ) && $stable(
      o_s_axi_rresp
  ));
  a_slverr_zero_data :
  assert property (o_s_axi_rvalid && (o_s_axi_rresp == RESP_SLVERR) |-> o_s_axi_rdata == '0);
`endif

endmodule
