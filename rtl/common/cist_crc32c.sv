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

  // Castagnoli polynomial, bit-reversed
  localparam logic [31:0] POLY_REFLECTED = 32'h82F6_3B78;

  always_comb begin
    logic [31:0] crc;
    crc = crc_i;
    for (int b = 0; b < BYTES * 8; b++) begin
      if (crc[0] ^ data_i[b]) begin
        crc = (crc >> 1) ^ POLY_REFLECTED;
      end else begin
        crc = crc >> 1;
      end
    end
    crc_o = crc;
  end

endmodule
