// ============================================================================
// cist_fifo_fv_sva.sv : flop FIFO order assertion
// ============================================================================

module cist_fifo_fv_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             full_o,
    input logic             pop_i,
    input logic [WIDTH-1:0] rdata_o,
    input logic             empty_o
);

  // Entries are kept by push number, 2 * DEPTH places for a plain modulo
  localparam int COPY_DEPTH = 2 * DEPTH;

  logic        [WIDTH-1:0] copy_q   [COPY_DEPTH];
  int unsigned             pushed_q;
  int unsigned             popped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed_q <= 0;
      popped_q <= 0;
    end else begin
      if (push_i && !full_o) begin
        copy_q[pushed_q%COPY_DEPTH] <= wdata_i;
        pushed_q                    <= pushed_q + 1;
      end
      if (pop_i && !empty_o) begin
        popped_q <= popped_q + 1;
      end
    end
  end

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i && !empty_o |-> rdata_o == copy_q[popped_q%COPY_DEPTH])
  else $error("%m: popped data differs from the order of pushes");

  a_head_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !empty_o |-> pushed_q != popped_q)
  else $error("%m: head shown with nothing held");

endmodule

bind cist_fifo cist_fifo_fv_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .wdata_i(wdata_i),
    .full_o (full_o),
    .pop_i  (pop_i),
    .rdata_o(rdata_o),
    .empty_o(empty_o)
);
