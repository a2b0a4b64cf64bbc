module shm_remainder #(
    parameter int IN_W = 144,
    parameter int REM_W = 32,
    parameter logic [REM_W-1:0] POLY = 32'h06CE_AB81
) (
    input  logic [ IN_W-1:0] i_value,
    output logic [REM_W-1:0] o_remainder
);

  typedef logic [REM_W-1:0][IN_W-1:0] matrix_t;

  // column j is x^(j+REM_W) mod P, stepped like the encoder's shift register,
  // so row i lists the input bits that feed remainder bit i
  function automatic matrix_t remainder_matrix();
    matrix_t             matrix;
    logic    [REM_W-1:0] column;
    matrix = '0;
    column = POLY;
    for (int j = 0; j < IN_W; j++) begin
      for (int i = 0; i < REM_W; i++) begin
        matrix[i][j] = column[i];
      end
      column = {column[REM_W-2:0], 1'b0} ^ (column[REM_W-1] ? POLY : '0);
    end
    return matrix;
  endfunction

  localparam matrix_t MATRIX = remainder_matrix();

  always_comb begin
    for (int i = 0; i < REM_W; i++) begin
      o_remainder[i] = ^(MATRIX[i] & i_value);
    end
  end

`ifndef SYNTHESIS
  if (POLY[0] != 1'b1) begin : g_poly_check
    $error("shm_remainder: a generator without its x^0 term is reducible");
  end
`endif

endmodule
