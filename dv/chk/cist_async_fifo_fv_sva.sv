// ============================================================================
// cist_async_fifo_fv_sva.sv : dual-clock FIFO order and flag assertions
// ============================================================================

module cist_async_fifo_fv_sva #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH) + 1
) (
    input logic             wclk_i,
    input logic             wrst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             full_o,
    input logic             rclk_i,
    input logic             rrst_ni,
    input logic             pop_i,
    input logic [WIDTH-1:0] rdata_o,
    input logic             empty_o,

    // Pointers and what the other side has seen of them
    input logic [PTR_W-1:0] wr_bin_q,
    input logic [PTR_W-1:0] rd_bin_q,
    input logic [PTR_W-1:0] rd_gray_at_wr,
    input logic [PTR_W-1:0] wr_gray_at_rd
);

  function automatic logic [PTR_W-1:0] to_binary(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  // ==========================================================================
  // Reference copy
  // ==========================================================================

  // Entries are kept by push number. The copy needs DEPTH + 1 places at most,
  // and 2 * DEPTH keeps the index a plain modulo.
  localparam int COPY_DEPTH = 2 * DEPTH;

  logic        [WIDTH-1:0] copy_q   [COPY_DEPTH];
  int unsigned             pushed_q;
  int unsigned             popped_q;
  int                      fill;

  assign fill = int'(pushed_q - popped_q);

  // The two sides may enter reset some cycles apart, so the copy restarts
  // while either side is in reset and is checked only with both out of it.
  logic either_reset;

  assign either_reset = !wrst_ni || !rrst_ni;

  always_ff @(posedge wclk_i) begin
    if (either_reset) begin
      pushed_q <= 0;
    end else if (push_i && !full_o) begin
      copy_q[pushed_q%COPY_DEPTH] <= wdata_i;
      pushed_q                    <= pushed_q + 1;
    end
  end

  always_ff @(posedge rclk_i) begin
    if (either_reset) begin
      popped_q <= 0;
    end else if (pop_i && !empty_o) begin
      popped_q <= popped_q + 1;
    end
  end

  // ==========================================================================
  // Write side
  // ==========================================================================

  a_push_full :
  assert property (@(posedge wclk_i) disable iff (either_reset) push_i |-> !full_o)
  else $error("%m: push while full");

  a_fill_range :
  assert property (@(posedge wclk_i) disable iff (either_reset) fill >= 0 && fill <= DEPTH)
  else $error("%m: %0d entries held", fill);

  a_not_full :
  assert property (@(posedge wclk_i) disable iff (either_reset) !full_o |-> fill < DEPTH)
  else $error("%m: full flag low with every entry taken");

  a_full_seen :
  assert property (@(posedge wclk_i) disable iff (either_reset) full_o == (PTR_W'(wr_bin_q - to_binary(
      rd_gray_at_wr
  )) == PTR_W'(DEPTH)))
  else $error("%m: full flag differs from the read pointer seen");

  // ==========================================================================
  // Read side
  // ==========================================================================

  a_pop_empty :
  assert property (@(posedge rclk_i) disable iff (either_reset) pop_i |-> !empty_o)
  else $error("%m: pop while empty");

  a_not_empty :
  assert property (@(posedge rclk_i) disable iff (either_reset) !empty_o |-> fill > 0)
  else $error("%m: empty flag low with nothing held");

  a_empty_seen :
  assert property (@(posedge rclk_i) disable iff (either_reset) empty_o == (to_binary(
      wr_gray_at_rd
  ) == rd_bin_q))
  else $error("%m: empty flag differs from the write pointer seen");

  a_order :
  assert property (@(posedge rclk_i) disable iff (either_reset)
    pop_i && !empty_o |-> rdata_o == copy_q[popped_q%COPY_DEPTH])
  else $error("%m: popped data differs from the order of pushes");

endmodule

bind cist_async_fifo cist_async_fifo_fv_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv_sva (
    .wclk_i       (wclk_i),
    .wrst_ni      (wrst_ni),
    .push_i       (push_i),
    .wdata_i      (wdata_i),
    .full_o       (full_o),
    .rclk_i       (rclk_i),
    .rrst_ni      (rrst_ni),
    .pop_i        (pop_i),
    .rdata_o      (rdata_o),
    .empty_o      (empty_o),
    .wr_bin_q     (wr_bin_q),
    .rd_bin_q     (rd_bin_q),
    .rd_gray_at_wr(rd_gray_at_wr),
    .wr_gray_at_rd(wr_gray_at_rd)
);
