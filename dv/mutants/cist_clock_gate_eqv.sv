// ============================================================================
// cist_clock_gate_eqv.sv : clock gate stand-in for mutant miters
// ============================================================================

// Both copies of a miter share clk_i, so their gated clocks are equal exactly
// when their enables are equal in every cycle. The stand-in passes the
// enable out in place of the latch and cell, which the proof cannot hold.
module cist_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic unused_inputs;
  assign unused_inputs = clk_i ^ test_en_i;

  assign clk_o = en_i;

endmodule
