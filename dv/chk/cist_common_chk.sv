// ============================================================================
// cist_common_chk.sv : FIFO and round-robin arbiter checkers
// ============================================================================

// The FIFO and arbiter checkers share this one file, so neither module
// carries the file's name.
/* verilator lint_off DECLFILENAME */

// ============================================================================
// FIFO
// ============================================================================

module cist_fifo_chk #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_i,
    input logic [  WIDTH-1:0] wdata_i,
    input logic               full_o,
    input logic               pop_i,
    input logic [  WIDTH-1:0] rdata_o,
    input logic               empty_o,
    input logic [COUNT_W-1:0] count_o
);

  // Handshake rules
  a_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("%m: push while full");

  a_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("%m: pop while empty");

  // Flags and count
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= COUNT_W'(DEPTH));

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (count_o == COUNT_W'(DEPTH)));

  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (count_o == '0));

  // Count one cycle on from its own push and pop
  logic [COUNT_W-1:0] count_expect_q;
  logic               count_known_q;

  always_ff @(posedge clk_i) begin
    count_expect_q <= count_o + COUNT_W'(push_i && !full_o) - COUNT_W'(pop_i && !empty_o);
    count_known_q  <= rst_ni;
  end

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_known_q |-> count_o == count_expect_q);

  // Data order against a shadow queue
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow.delete();
    end else begin
      if (pop_i && !empty_o) begin
        a_pop_data :
        assert (shadow.size() != 0 && rdata_o == shadow[0])
        else $error("%m: head data differs from the order of pushes");
        if (shadow.size() != 0) begin
          void'(shadow.pop_front());
        end
      end
      if (push_i && !full_o) begin
        shadow.push_back(wdata_i);
      end
    end
  end

endmodule

// ============================================================================
// Round-robin arbiter
// ============================================================================

module cist_rr_arb_chk #(
    parameter int N     = 4,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [    N-1:0] req_i,
    input logic             take_i,
    input logic [    N-1:0] gnt_o,
    input logic [IDX_W-1:0] gnt_idx_o
);

  localparam int WAIT_W = $clog2(N + 1);

  // Grant shape
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_grant_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o != '0) == (req_i != '0));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o != '0) |-> gnt_o[gnt_idx_o]);

  // A held request is taken before N - 1 others are
  for (genvar i = 0; i < N; i++) begin : g_fair

    logic [WAIT_W-1:0] passed_over_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (take_i && gnt_o[i])) begin
        passed_over_q <= '0;
      end else if (take_i) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_over_q < WAIT_W'(N))
    else $error("%m: requester %0d passed over %0d times", i, passed_over_q);

  end

endmodule

// ============================================================================
// Binding
// ============================================================================

bind cist_fifo cist_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (.*);

bind cist_rr_arb cist_rr_arb_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_rr_arb_chk (.*);
