// ============================================================================
// cist_lbist_decomp_chk.sv : decompressor assertions
// ============================================================================

module cist_lbist_decomp_chk
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // Links
    input mode_e                  mode,
    input logic  [    RING_W-1:0] prpg_seed,
    input logic                   shift_pulse,
    input logic                   run_start,
    input logic                   step_valid,
    input beat_e                  step_kind,
    input logic  [NUM_CHAINS-1:0] scan_in_o,

    // Internal state
    input logic [RING_W-1:0] ring_q
);

  logic header_step;
  logic init_step;
  logic shift_step;

  assign header_step = step_valid && (step_kind == BEAT_HEADER);
  assign init_step   = step_valid && (step_kind == BEAT_INIT);
  assign shift_step  = step_valid && (step_kind == BEAT_SHIFT);

  // Checks that reach past one edge carry the sampled reset, because disable
  // iff does not stop the attempt at the edge that ends a reset of one cycle
  // driven from a clock edge.

  // Values one cycle back
  logic [NUM_CHAINS-1:0] scan_in_prev_q;
  logic [    RING_W-1:0] ring_prev_q;

  always_ff @(posedge clk_i) begin
    scan_in_prev_q <= scan_in_o;
    ring_prev_q    <= ring_q;
  end

  // ==========================================================================
  // Scan-in registers
  // ==========================================================================

  a_scan_in_on_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !run_start && !shift_pulse |=> (scan_in_o === scan_in_prev_q))
  else $error("%m: scan-in registers moved without a shift pulse");

  a_scan_in_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_start |=> scan_in_o === '0)
  else $error("%m: scan-in registers not cleared at the start");

  // ==========================================================================
  // Ring generator
  // ==========================================================================

  logic [RING_W-1:0] seed_q;

  always_ff @(posedge clk_i) begin
    seed_q <= prpg_seed;
  end

  a_ring_seed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && run_start && (mode == MODE_LBIST) |=> ring_q === seed_q)
  else $error("%m: ring generator not loaded from the seed");

  a_ring_header_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !run_start && header_step |=> ring_q === '0)
  else $error("%m: header beat left the ring generator set");

  a_ring_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !run_start && !header_step && !init_step && !shift_pulse |=> (ring_q === ring_prev_q))
  else $error("%m: ring generator moved without a beat or a pulse");

  a_ring_bypass_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && (mode == MODE_BYPASS) && !run_start |=> (ring_q === ring_prev_q))
  else $error("%m: ring generator moved in bypass mode");

  // A stream-mode pulse without its beat would shift in stale channel data
  a_pulse_has_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift_pulse && (mode != MODE_LBIST) |-> shift_step)
  else $error("%m: shift pulse in a stream mode without its shift beat");

  a_beat_has_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_step |-> shift_pulse)
  else $error("%m: shift beat without its shift pulse");

endmodule

bind cist_lbist_decomp cist_lbist_decomp_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .mode       (cfg.mode),
    .prpg_seed  (cfg.prpg_seed),
    .shift_pulse(clk.shift_pulse),
    .run_start  (resp.run_start),
    .step_valid (beat.step_valid),
    .step_kind  (beat.step_kind),
    .scan_in_o  (scan_in_o),
    .ring_q     (ring_q)
);
