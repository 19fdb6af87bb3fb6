// ============================================================================
// cist_rr_arb.sv : round-robin arbiter
// ============================================================================

module cist_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             take_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o
);

  // Requesters above the last winner have priority
  logic [N-1:0] upper_q;
  logic [N-1:0] upper_req;
  logic [N-1:0] pick_from;
  logic [N-1:0] grant;
  logic [N-1:0] above_grant;

  assign upper_req = req_i & upper_q;
  assign pick_from = (upper_req != '0) ? upper_req : req_i;

  // Lowest set bit
  always_comb begin
    grant     = '0;
    gnt_idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        grant     = '0;
        grant[i]  = 1'b1;
        gnt_idx_o = IDX_W'(i);
      end
    end
  end

  // Mask of positions strictly above the winner
  always_comb begin
    above_grant = '0;
    for (int i = 1; i < N; i++) begin
      above_grant[i] = above_grant[i-1] | grant[i-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      upper_q <= '1;
    end else if (take_i && (req_i != '0)) begin
      upper_q <= above_grant;
    end
  end

  assign gnt_o = grant;

endmodule
