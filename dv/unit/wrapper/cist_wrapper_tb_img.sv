// ============================================================================
// cist_wrapper_tb_img.sv : image word consumer with random ready
// ============================================================================

module cist_wrapper_tb_img
  import cist_wrapper_tb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          cist_wimg_if.dst img
);

  int unsigned ready_pct = 60;
  bit hold = 1'b0;
  token_t got[$];

  logic ready_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && img.valid && ready_q) begin
      got.push_back('{sof: img.sof, cut: img.cut, data: img.data, at: $realtime});
    end
    ready_q <= rst_n && !hold && ($urandom_range(99, 0) < ready_pct);
  end

  assign img.ready = ready_q;

endmodule
