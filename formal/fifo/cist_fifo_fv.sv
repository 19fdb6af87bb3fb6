// ============================================================================
// cist_fifo_fv.sv : flop FIFO order and flag proof harness
// ============================================================================

module cist_fifo_fv #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             pop_i,

    // Two marked values, held constant
    input logic [WIDTH-1:0] mark_a_i,
    input logic [WIDTH-1:0] mark_b_i
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic               full;
  logic               empty;
  logic [  WIDTH-1:0] rdata;
  logic [COUNT_W-1:0] count;

  cist_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .full_o (full),
      .pop_i  (pop_i),
      .rdata_o(rdata),
      .empty_o(empty),
      .count_o(count)
  );

  // ==========================================================================
  // Reference count and marked values
  // ==========================================================================

  logic do_push;
  logic do_pop;

  assign do_push = push_i && rst_ni;
  assign do_pop  = pop_i && rst_ni;

  // The proof starts in reset. The initial value exists for the solver only,
  // which has no other way to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic               first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic               rst_nq;
  logic [  WIDTH-1:0] mark_a_q;
  logic [  WIDTH-1:0] mark_b_q;
  logic [COUNT_W-1:0] fill_q;

  // Each mark is waiting, inside with a number of entries ahead of it, or gone
  logic               a_in_q;
  logic               a_gone_q;
  logic [COUNT_W-1:0] a_ahead_q;
  logic               b_in_q;
  logic               b_gone_q;
  logic [COUNT_W-1:0] b_ahead_q;

  always_ff @(posedge clk_i) begin
    first_q  <= 1'b0;
    rst_nq   <= rst_ni;
    mark_a_q <= mark_a_i;
    mark_b_q <= mark_b_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q    <= '0;
      a_in_q    <= 1'b0;
      a_gone_q  <= 1'b0;
      a_ahead_q <= '0;
      b_in_q    <= 1'b0;
      b_gone_q  <= 1'b0;
      b_ahead_q <= '0;
    end else begin
      fill_q <= fill_q + COUNT_W'(do_push) - COUNT_W'(do_pop);

      if (do_push && (wdata_i == mark_a_i)) begin
        a_in_q    <= 1'b1;
        a_ahead_q <= fill_q - COUNT_W'(do_pop);
      end else if (a_in_q && do_pop) begin
        if (a_ahead_q == '0) begin
          a_in_q   <= 1'b0;
          a_gone_q <= 1'b1;
        end else begin
          a_ahead_q <= a_ahead_q - 1'b1;
        end
      end

      if (do_push && (wdata_i == mark_b_i)) begin
        b_in_q    <= 1'b1;
        b_ahead_q <= fill_q - COUNT_W'(do_pop);
      end else if (b_in_q && do_pop) begin
        if (b_ahead_q == '0) begin
          b_in_q   <= 1'b0;
          b_gone_q <= 1'b1;
        end else begin
          b_ahead_q <= b_ahead_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q) begin
      assume ((mark_a_i == mark_a_q) && (mark_b_i == mark_b_q));
    end
    assume (mark_a_i != mark_b_i);

    // Legal use
    if (full) assume (!push_i);
    if (empty) assume (!pop_i);

    // Each mark is pushed once, A before B
    if (a_in_q || a_gone_q) assume (!(push_i && (wdata_i == mark_a_i)));
    if (b_in_q || b_gone_q) assume (!(push_i && (wdata_i == mark_b_i)));
    if (!a_in_q && !a_gone_q) assume (!(push_i && (wdata_i == mark_b_i)));
  end

  // ==========================================================================
  // Flags
  // ==========================================================================

  logic settled;

  assign settled = !first_q && rst_nq;

  a_count :
  assert property (@(posedge clk_i) !settled || (count == fill_q));

  a_full :
  assert property (@(posedge clk_i) !settled || (full == (fill_q == COUNT_W'(DEPTH))));

  a_empty :
  assert property (@(posedge clk_i) !settled || (empty == (fill_q == '0)));

  // ==========================================================================
  // Order
  // ==========================================================================

  // A is at the head exactly when every entry ahead of it has left
  a_head :
  assert property (@(posedge clk_i)
    !(settled && a_in_q && (a_ahead_q == '0)) || (!empty && (rdata == mark_a_i)));

  a_ahead_inside :
  assert property (@(posedge clk_i) !(settled && a_in_q) || (a_ahead_q < fill_q));

  a_no_repeat :
  assert property (@(posedge clk_i) !(settled && a_gone_q && pop_i) || (rdata != mark_a_i));

  a_b_after_a :
  assert property (@(posedge clk_i) !(settled && b_in_q && (b_ahead_q == '0) && pop_i) || a_gone_q);

  a_b_head :
  assert property (@(posedge clk_i)
    !(settled && b_in_q && (b_ahead_q == '0)) || (!empty && (rdata == mark_b_i)));

  // ==========================================================================
  // Invariants for the induction step
  // ==========================================================================

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Slot that is the given number of entries behind the head
  function automatic logic [PTR_W-1:0] slot_after(input logic [PTR_W-1:0] head,
                                                  input logic [COUNT_W-1:0] ahead);
    return PTR_W'((32'(head) + 32'(ahead)) % DEPTH);
  endfunction

  logic [PTR_W-1:0] a_slot;
  logic [PTR_W-1:0] b_slot;

  assign a_slot = slot_after(u_fifo.rd_ptr_q, a_ahead_q);
  assign b_slot = slot_after(u_fifo.rd_ptr_q, b_ahead_q);

  // Range checks are constant at some depths, where the width alone keeps
  // the value in range.
  /* verilator lint_off CMPCONST */
  always_comb begin
    if (settled) begin
      a_inv_ptr : assert (u_fifo.wr_ptr_q == slot_after(u_fifo.rd_ptr_q, fill_q));
      a_inv_ptr_range : assert ((32'(u_fifo.wr_ptr_q) < DEPTH) && (32'(u_fifo.rd_ptr_q) < DEPTH));
      a_inv_fill : assert (fill_q <= COUNT_W'(DEPTH));
      a_inv_marks : assert (!(a_in_q && a_gone_q) && !(b_in_q && b_gone_q));
      a_inv_b_after : assert (!(b_in_q || b_gone_q) || a_in_q || a_gone_q);
      if (a_in_q) begin
        a_inv_a_slot : assert ((u_fifo.slots_q[a_slot] == mark_a_i) && (a_ahead_q < fill_q));
      end
      if (b_in_q) begin
        a_inv_b_slot :
        assert ((u_fifo.slots_q[b_slot] == mark_b_i) && (b_ahead_q < fill_q)
                               && (!a_in_q || (a_ahead_q < b_ahead_q)));
      end
    end
  end
  /* verilator lint_on CMPCONST */

  // Every held entry other than the marks' own slots differs from them
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [COUNT_W-1:0] place;
    logic               held_here;

    assign place     = COUNT_W'((32'(slot) + DEPTH - 32'(u_fifo.rd_ptr_q)) % DEPTH);
    assign held_here = place < fill_q;

    always_comb begin
      if (settled && held_here) begin
        if (!(a_in_q && (PTR_W'(slot) == a_slot))) begin
          a_inv_a_once : assert (u_fifo.slots_q[slot] != mark_a_i);
        end
        if (!(b_in_q && (PTR_W'(slot) == b_slot))) begin
          a_inv_b_once : assert (u_fifo.slots_q[slot] != mark_b_i);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_both_out :
  cover property (@(posedge clk_i) settled && b_gone_q && full);

endmodule
