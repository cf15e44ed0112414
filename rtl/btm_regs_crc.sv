module btm_regs_crc (
    input  logic [31:0] crc_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hedb8_8320;

  typedef logic [31:0][31:0] matrix_t;

  // row i holds the inputs that feed output bit i; the matrix is built at elaboration
  // from 32 reflected shifts of each single input bit
  function automatic matrix_t xor_rows();
    matrix_t rows;
    logic [31:0] column;
    rows = '0;
    for (int k = 0; k < 32; k++) begin
      column = 32'd1 << k;
      for (int step = 0; step < 32; step++) begin
        column = column[0] ? ((column >> 1) ^ Polynomial) : (column >> 1);
      end
      for (int i = 0; i < 32; i++) rows[i][k] = column[i];
    end
    return rows;
  endfunction

  localparam matrix_t XorRows = xor_rows();

  logic [31:0] mixed;

  assign mixed = crc_i ^ data_i;

  always_comb begin
    for (int i = 0; i < 32; i++) crc_o[i] = ^(mixed & XorRows[i]);
  end

endmodule
