// ============================================================================
// cist_lbist_tb_pulses.sv : partition clock pulses of the last edge
// ============================================================================

module cist_lbist_tb_pulses #(
    parameter int NUM_DOMAINS = 2
) (
    input  logic                   clk_i,
    input  logic [NUM_DOMAINS-1:0] part_clk_o,
    output logic [NUM_DOMAINS-1:0] pulsed_o
);

  // Each gated clock edge bumps a counter, and the falling edge of clk_i turns
  // the change into 'pulsed_o', which then names the pulses of the last edge.
  // Both are stable at the next rising edge, where the properties sample.
  int unsigned pulse_count[NUM_DOMAINS];
  int unsigned pulse_seen [NUM_DOMAINS];

  initial begin
    foreach (pulse_count[d]) begin
      pulse_count[d] = 0;
      pulse_seen[d]  = 0;
    end
    pulsed_o = '0;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge part_clk_o[d]) pulse_count[d] = pulse_count[d] + 1;
  end

  always @(negedge clk_i) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pulsed_o[d]   = pulse_count[d] != pulse_seen[d];
      pulse_seen[d] = pulse_count[d];
    end
  end

endmodule
