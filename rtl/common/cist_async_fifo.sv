// ============================================================================
// cist_async_fifo.sv : dual-clock FIFO with Gray pointers
// ============================================================================

module cist_async_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    // Write side
    input  logic             wclk_i,
    input  logic             wrst_ni,
    input  logic             push_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic             full_o,

    // Read side
    input  logic             rclk_i,
    input  logic             rrst_ni,
    input  logic             pop_i,
    output logic [WIDTH-1:0] rdata_o,
    output logic             empty_o
);

  localparam int IDX_W = $clog2(DEPTH);
  localparam int PTR_W = IDX_W + 1;
  localparam logic [PTR_W-1:0] TOP_TWO = PTR_W'(3) << (PTR_W - 2);

  if (DEPTH < 2 || (1 << IDX_W) != DEPTH) begin : g_bad_depth
    $error("cist_async_fifo: DEPTH must be a power of two of at least 2");
  end

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  logic [WIDTH-1:0] slots_q       [DEPTH];

  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_bin_next;
  logic [PTR_W-1:0] rd_gray_at_wr;
  logic             do_push;

  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_bin_next;
  logic [PTR_W-1:0] wr_gray_at_rd;
  logic             do_pop;

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------

  // Full when the pointers differ in the two top Gray bits only
  assign full_o      = (wr_gray_q == (rd_gray_at_wr ^ TOP_TWO));
  assign do_push     = push_i && !full_o;
  assign wr_bin_next = wr_bin_q + PTR_W'(do_push);

  always_ff @(posedge wclk_i) begin
    if (!wrst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= to_gray(wr_bin_next);
    end
  end

  always_ff @(posedge wclk_i) begin
    if (do_push) begin
      slots_q[wr_bin_q[IDX_W-1:0]] <= wdata_i;
    end
  end

  cist_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_at_wr)
  );

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------

  assign empty_o     = (rd_gray_q == wr_gray_at_rd);
  assign do_pop      = pop_i && !empty_o;
  assign rd_bin_next = rd_bin_q + PTR_W'(do_pop);

  always_ff @(posedge rclk_i) begin
    if (!rrst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= to_gray(rd_bin_next);
    end
  end

  // Storage is read across the crossing, stable once the pointer shows it
  assign rdata_o = slots_q[rd_bin_q[IDX_W-1:0]];

  cist_sync #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_at_rd)
  );

endmodule
