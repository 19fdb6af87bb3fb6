// ============================================================================
// cist_sram_1rw_model.sv : behavioural single-port SRAM macro
// ============================================================================

module cist_sram_1rw_model #(
    parameter int WORDS  = 256,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] words_q[WORDS];

  // Read data changes only on a read and holds through writes
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if ($isunknown(we_in) || $isunknown(addr_in)) begin
        $error("%m: unknown we_in or addr_in with ce_in high");
        rd_out <= 'x;
      end else if (we_in) begin
        words_q[addr_in] <= wd_in;
      end else begin
        rd_out <= words_q[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      $error("%m: unknown ce_in");
      rd_out <= 'x;
    end
  end

endmodule
