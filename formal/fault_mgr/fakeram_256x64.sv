// ============================================================================
// fakeram_256x64.sv : one-row pass map macro for the proofs
// ============================================================================

// Only the row of the marked snippet is stored. A read of any other row
// returns a free value, so the proof covers every content of the other rows.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] row_q;
  logic        marked;

  // Left undriven, so that the formal flow makes it a free input
  /* verilator lint_off UNDRIVEN */
  logic [63:0] other_row;
  /* verilator lint_on UNDRIVEN */

  assign marked = (addr_in == cist_fault_mgr_fv.mark_snippet_i);

  always_ff @(posedge clk) begin
    if (ce_in && we_in && marked) begin
      row_q <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= marked ? row_q : other_row;
    end
  end

endmodule
