// ============================================================================
// cist_async_fifo_fv.sv : dual-clock FIFO order and flag proof harness
// ============================================================================

module cist_async_fifo_fv #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             wclk_i,
    input logic             rclk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             pop_i,

    // Two marked values, held constant
    input logic [WIDTH-1:0] mark_a_i,
    input logic [WIDTH-1:0] mark_b_i
);

  localparam int COUNT_W = $clog2(DEPTH) + 2;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic             full;
  logic             empty;
  logic [WIDTH-1:0] rdata;

  // Both sides share one reset, as the wrapper holds each side in reset until
  // both resets have ended.
  cist_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wclk_i (wclk_i),
      .wrst_ni(rst_ni),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .full_o (full),
      .rclk_i (rclk_i),
      .rrst_ni(rst_ni),
      .pop_i  (pop_i),
      .rdata_o(rdata),
      .empty_o(empty)
  );

  // ==========================================================================
  // Reset seen by both clocks
  // ==========================================================================

  // The reset is held until both clocks have seen it and is then released
  // for good. A later reset of both sides clears every control flop again,
  // so it starts the same proof over. The initial values exist for the solver
  // only, which has no other way to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic w_reset_seen_q = 1'b0;
  logic r_reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic reset_done;

  always_ff @(posedge wclk_i) begin
    if (!rst_ni) begin
      w_reset_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge rclk_i) begin
    if (!rst_ni) begin
      r_reset_seen_q <= 1'b1;
    end
  end

  assign reset_done = w_reset_seen_q && r_reset_seen_q;

  // ==========================================================================
  // Reference counts and marked values
  // ==========================================================================

  logic               do_push;
  logic               do_pop;
  logic [COUNT_W-1:0] pushed_q;
  logic [COUNT_W-1:0] popped_q;
  logic [COUNT_W-1:0] fill;

  assign do_push = push_i && rst_ni;
  assign do_pop  = pop_i && rst_ni;
  assign fill    = pushed_q - popped_q;

  // A is tracked by the number of pushes before it, B only for order
  logic               a_in_q;
  logic [COUNT_W-1:0] a_index_q;
  logic               a_gone_q;
  logic               b_in_q;
  logic [COUNT_W-1:0] b_index_q;
  logic               b_gone_q;

  always_ff @(posedge wclk_i) begin
    if (!rst_ni) begin
      pushed_q  <= '0;
      a_in_q    <= 1'b0;
      a_index_q <= '0;
      b_in_q    <= 1'b0;
      b_index_q <= '0;
    end else if (do_push) begin
      pushed_q <= pushed_q + 1'b1;
      if (wdata_i == mark_a_i) begin
        a_in_q    <= 1'b1;
        a_index_q <= pushed_q;
      end
      if (wdata_i == mark_b_i) begin
        b_in_q    <= 1'b1;
        b_index_q <= pushed_q;
      end
    end
  end

  always_ff @(posedge rclk_i) begin
    if (!rst_ni) begin
      popped_q <= '0;
      a_gone_q <= 1'b0;
      b_gone_q <= 1'b0;
    end else if (do_pop) begin
      popped_q <= popped_q + 1'b1;
      if (a_in_q && (popped_q == a_index_q)) begin
        a_gone_q <= 1'b1;
      end
      if (b_in_q && (rdata == mark_b_i)) begin
        b_gone_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic [WIDTH-1:0] mark_a_q;
  logic [WIDTH-1:0] mark_b_q;
  /* verilator lint_off PROCASSINIT */
  logic             marks_set_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge wclk_i) begin
    mark_a_q    <= mark_a_i;
    mark_b_q    <= mark_b_i;
    marks_set_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == reset_done);
    if (marks_set_q) assume ((mark_a_i == mark_a_q) && (mark_b_i == mark_b_q));
    assume (mark_a_i != mark_b_i);

    // Legal use
    if (full) assume (!push_i);
    if (empty) assume (!pop_i);

    // Each mark is pushed once, A before B
    if (a_in_q) assume (!(push_i && (wdata_i == mark_a_i)));
    if (b_in_q) assume (!(push_i && (wdata_i == mark_b_i)));
    if (!a_in_q) assume (!(push_i && (wdata_i == mark_b_i)));
  end

  // ==========================================================================
  // Flags
  // ==========================================================================

  // The flags may lag behind the other side, never run ahead of it
  a_fill_range :
  assert property (@(posedge wclk_i) !reset_done || (fill <= COUNT_W'(DEPTH)));

  a_not_full :
  assert property (@(posedge wclk_i) !(reset_done && !full) || (fill < COUNT_W'(DEPTH)));

  a_not_empty :
  assert property (@(posedge rclk_i) !(reset_done && !empty) || (fill != '0));

  // ==========================================================================
  // Order
  // ==========================================================================

  a_head :
  assert property (@(posedge rclk_i)
    !(reset_done && pop_i && a_in_q && !a_gone_q && (popped_q == a_index_q)) || (rdata == mark_a_i));

  a_no_repeat :
  assert property (@(posedge rclk_i) !(reset_done && pop_i && a_gone_q) || (rdata != mark_a_i));

  a_b_after_a :
  assert property (@(posedge rclk_i)
    !(reset_done && pop_i && b_in_q && !b_gone_q && (rdata == mark_b_i)) || a_gone_q);

  // ==========================================================================
  // Invariants for the induction step
  // ==========================================================================

  localparam int IDX_W = $clog2(DEPTH);
  localparam int PTR_W = IDX_W + 1;

  function automatic logic [PTR_W-1:0] to_binary(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [  PTR_W-1:0] wr_bin;
  logic [  PTR_W-1:0] rd_bin;
  logic [  PTR_W-1:0] wr_seen_meta;
  logic [  PTR_W-1:0] wr_seen;
  logic [  PTR_W-1:0] rd_seen_meta;
  logic [  PTR_W-1:0] rd_seen;
  logic [  PTR_W-1:0] held;
  logic [COUNT_W-1:0] a_place;
  logic [COUNT_W-1:0] b_place;

  assign wr_bin       = u_fifo.wr_bin_q;
  assign rd_bin       = u_fifo.rd_bin_q;
  assign wr_seen_meta = to_binary(u_fifo.u_wr_ptr_sync.meta_q);
  assign wr_seen      = to_binary(u_fifo.u_wr_ptr_sync.sync_q);
  assign rd_seen_meta = to_binary(u_fifo.u_rd_ptr_sync.meta_q);
  assign rd_seen      = to_binary(u_fifo.u_rd_ptr_sync.sync_q);
  assign held         = wr_bin - rd_bin;
  assign a_place      = a_index_q - popped_q;
  assign b_place      = b_index_q - popped_q;

  always_comb begin
    a_inv_marks_held : assert (!w_reset_seen_q || marks_set_q);

    // A side that has seen the reset stays cleared until the reset ends
    if (w_reset_seen_q && !reset_done) begin
      a_inv_w_cleared :
      assert ((pushed_q == '0) && (wr_bin == '0) && (u_fifo.wr_gray_q == '0)
                                && (u_fifo.u_rd_ptr_sync.meta_q == '0)
                                && (u_fifo.u_rd_ptr_sync.sync_q == '0) && !a_in_q && !b_in_q);
    end
    if (r_reset_seen_q && !reset_done) begin
      a_inv_r_cleared :
      assert ((popped_q == '0) && (rd_bin == '0) && (u_fifo.rd_gray_q == '0)
                                && (u_fifo.u_wr_ptr_sync.meta_q == '0)
                                && (u_fifo.u_wr_ptr_sync.sync_q == '0) && !a_gone_q && !b_gone_q);
    end

    if (reset_done) begin
      // Pointers follow the reference counts
      a_inv_wr_bin : assert (wr_bin == pushed_q[PTR_W-1:0]);
      a_inv_rd_bin : assert (rd_bin == popped_q[PTR_W-1:0]);
      a_inv_wr_gray : assert (u_fifo.wr_gray_q == (wr_bin ^ (wr_bin >> 1)));
      a_inv_rd_gray : assert (u_fifo.rd_gray_q == (rd_bin ^ (rd_bin >> 1)));
      a_inv_fill : assert (fill <= COUNT_W'(DEPTH));

      // Flags are exact against the pointer each side has seen
      a_full_seen : assert (full == ((wr_bin - rd_seen) == PTR_W'(DEPTH)));
      a_empty_seen : assert (empty == (wr_seen == rd_bin));

      // Each side sees an older pointer of the other, never a newer one
      a_inv_wr_seen :
      assert ((wr_bin - wr_seen_meta) <= (wr_bin - wr_seen) && (wr_bin - wr_seen) <= held);
      a_inv_rd_seen :
      assert (held <= (wr_bin - rd_seen_meta)
                              && (wr_bin - rd_seen_meta) <= (wr_bin - rd_seen)
                              && (wr_bin - rd_seen) <= PTR_W'(DEPTH));

      // Marks sit where their push put them, and nowhere else
      a_inv_a_gone : assert (!a_gone_q || a_in_q);
      a_inv_b_in : assert (!b_in_q || a_in_q);
      a_inv_b_gone : assert (!b_gone_q || (b_in_q && a_gone_q));
      if (a_in_q && !a_gone_q) begin
        a_inv_a_place : assert (a_place < fill);
        a_inv_a_slot : assert (u_fifo.slots_q[a_index_q[IDX_W-1:0]] == mark_a_i);
      end
      if (b_in_q && !b_gone_q) begin
        a_inv_b_place : assert ((b_place < fill) && (a_gone_q || (a_place < b_place)));
        a_inv_b_slot : assert (u_fifo.slots_q[b_index_q[IDX_W-1:0]] == mark_b_i);
      end
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic held_here;

    assign held_here = COUNT_W'(IDX_W'(IDX_W'(slot) - rd_bin[IDX_W-1:0])) < fill;

    always_comb begin
      if (reset_done && held_here) begin
        if (!(a_in_q && !a_gone_q && (a_index_q[IDX_W-1:0] == IDX_W'(slot)))) begin
          a_inv_a_once : assert (u_fifo.slots_q[slot] != mark_a_i);
        end
        if (!(b_in_q && !b_gone_q && (b_index_q[IDX_W-1:0] == IDX_W'(slot)))) begin
          a_inv_b_once : assert (u_fifo.slots_q[slot] != mark_b_i);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_full :
  cover property (@(posedge wclk_i) reset_done && full && a_in_q);

  c_both_out :
  cover property (@(posedge rclk_i) reset_done && b_gone_q);

endmodule
