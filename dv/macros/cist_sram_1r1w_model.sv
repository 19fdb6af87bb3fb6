// ============================================================================
// cist_sram_1r1w_model.sv : behavioural 1R1W register-file macro
// ============================================================================

module cist_sram_1r1w_model #(
    parameter int WORDS  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] words_q[WORDS];

  // Write port, a set mask bit writes that bit
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      if ($isunknown(waddr_in)) begin
        $error("%m: unknown waddr_in with wen_in high");
      end else begin
        words_q[waddr_in] <= (words_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      $error("%m: unknown wen_in");
    end
  end

  // Read port, a same-cycle write is not seen
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if ($isunknown(raddr_in)) begin
        $error("%m: unknown raddr_in with ren_in high");
        rdata_out <= 'x;
      end else begin
        rdata_out <= words_q[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      $error("%m: unknown ren_in");
      rdata_out <= 'x;
    end
  end

endmodule
