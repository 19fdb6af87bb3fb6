// ============================================================================
// cist_crc32c.sv : combinational CRC-32C update
// ============================================================================

module cist_crc32c #(
    parameter int BYTES = 8
) (
    input  logic [       31:0] crc_i,
    input  logic [BYTES*8-1:0] data_i,
    output logic [       31:0] crc_o
);

  localparam int DATA_W = BYTES * 8;
  localparam int IN_W = 32 + DATA_W;

  // Castagnoli polynomial, bit-reversed
  localparam logic [31:0] POLY_REFLECTED = 32'h82F6_3B78;

  typedef logic [31:0][IN_W-1:0] matrix_t;

  // --------------------------------------------------------------------------
  // Update matrix
  // --------------------------------------------------------------------------

  function automatic logic [31:0] serial_update(logic [31:0] crc, logic [DATA_W-1:0] data);
    for (int b = 0; b < DATA_W; b++) begin
      if (crc[0] ^ data[b]) begin
        crc = (crc >> 1) ^ POLY_REFLECTED;
      end else begin
        crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  // Row i holds the inputs {data_i, crc_i} whose XOR gives crc_o[i]. The
  // serial form above maps to a chain one bit long per data bit in synthesis,
  // so the parallel XOR trees are built from this constant matrix instead.
  function automatic matrix_t update_matrix();
    matrix_t matrix;
    logic [IN_W-1:0] unit;
    logic [31:0] column;
    for (int j = 0; j < IN_W; j++) begin
      unit   = IN_W'(1) << j;
      column = serial_update(unit[31:0], unit[IN_W-1:32]);
      for (int i = 0; i < 32; i++) begin
        matrix[i][j] = column[i];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t MATRIX = update_matrix();

  // --------------------------------------------------------------------------
  // XOR trees
  // --------------------------------------------------------------------------

  logic [IN_W-1:0] terms;

  assign terms = {data_i, crc_i};

  for (genvar i = 0; i < 32; i++) begin : g_bit
    assign crc_o[i] = ^(terms & MATRIX[i]);
  end

endmodule
