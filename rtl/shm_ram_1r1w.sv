module shm_ram_1r1w #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 388,
  parameter bit LIVE_IN_FLOPS = 1'b1,
  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int READ_LATENCY = LIVE_IN_FLOPS ? 1 : 2
) (
  input  logic             i_clk,
  input  logic             i_rd_en,
  input  logic [AW-1:0]    i_rd_addr,
  output logic [WIDTH-1:0] o_rd_data,
  input  logic             i_wr_en,
  input  logic [AW-1:0]    i_wr_addr,
  input  logic [WIDTH-1:0] i_wr_data
);
endmodule
