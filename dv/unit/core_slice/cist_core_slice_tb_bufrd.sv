// ============================================================================
// cist_core_slice_tb_bufrd.sv : snippet buffer row port responder
// ============================================================================

module cist_core_slice_tb_bufrd
  import cist_pkg::*;
  import cist_core_slice_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    cist_bufrd_if port
);

  int unsigned                 grant_pct = 60;

  logic                        allow_q;
  int unsigned                 waited;
  logic                        stage_valid_q;
  logic                        stage_sel_q;
  logic        [ROW_IDX_W-1:0] stage_row_q;

  // Grant is combinational in the request cycle, as at the bank arbiter
  assign port.gnt = port.req && allow_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      allow_q <= 1'b0;
      waited = 0;
      stage_valid_q <= 1'b0;
      port.rvalid   <= 1'b0;
      port.rdata    <= '0;
    end else begin
      if (port.req && !port.gnt) begin
        waited++;
      end else begin
        waited = 0;
      end

      // Every request is granted within eight cycles
      allow_q <= (($urandom % 100) < grant_pct) || (waited >= 6);

      stage_valid_q <= port.req && port.gnt;
      stage_sel_q <= port.buf_sel;
      stage_row_q <= port.row;
      port.rvalid <= stage_valid_q;
      if (stage_valid_q) begin
        port.rdata <= images[stage_sel_q].row(stage_row_q);
      end else begin
        port.rdata <= {ROW_W{1'bx}};
      end
    end
  end

endmodule
