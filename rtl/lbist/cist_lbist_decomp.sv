// ============================================================================
// cist_lbist_decomp.sv : ring generator, phase shifter and scan-in registers
// ============================================================================

module cist_lbist_decomp
  import cist_lbist_pkg::*;
  import cist_lbist_taps_pkg::TAPS;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    cist_lbist_cfg_if.unit      cfg,
    cist_lbist_clk_if.datapath  clk,
    cist_lbist_beat_if.datapath beat,
    cist_lbist_resp_if.decomp   resp,

    output logic [NUM_CHAINS-1:0] scan_in_o
);

  // ==========================================================================
  // Mode flags
  // ==========================================================================

  // The mode is copied every cycle to take the register file's decode off the
  // per-chain selects. Software writes it at least two cycles before a start.
  logic lbist_q;
  logic compress_q;
  logic bypass_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lbist_q    <= 1'b0;
      compress_q <= 1'b0;
      bypass_q   <= 1'b0;
    end else begin
      lbist_q    <= (cfg.mode == MODE_LBIST);
      compress_q <= (cfg.mode == MODE_COMPRESS);
      bypass_q   <= (cfg.mode == MODE_BYPASS);
    end
  end

  // ==========================================================================
  // Ring generator
  // ==========================================================================

  logic [RING_W-1:0] ring_q;
  logic [RING_W-1:0] ring_shifted;
  logic [RING_W-1:0] injection;
  logic              header_step;
  logic              init_step;
  logic              inject_pulse;
  logic              free_pulse;

  assign ring_shifted = {ring_q[RING_W-2:0], 1'b0} ^ (ring_q[RING_W-1] ? RING_POLY : '0);

  // Channel k lands on bit floor(64 k / NUM_CHANNELS)
  always_comb begin
    injection = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      injection[inject_bit(channel, NUM_CHANNELS)] = beat.step_data[channel];
    end
  end

  assign header_step  = beat.step_valid && (beat.step_kind == BEAT_HEADER);
  assign init_step    = beat.step_valid && (beat.step_kind == BEAT_INIT);
  assign inject_pulse = clk.shift_pulse && compress_q;
  assign free_pulse   = clk.shift_pulse && lbist_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_q <= '0;
    end else if (resp.run_start) begin
      ring_q <= lbist_q ? cfg.prpg_seed : '0;
    end else if (header_step) begin
      ring_q <= '0;
    end else if (init_step || inject_pulse) begin
      ring_q <= ring_shifted ^ injection;
    end else if (free_pulse) begin
      ring_q <= ring_shifted;
    end
  end

  // ==========================================================================
  // Phase shifter and bypass chains
  // ==========================================================================

  logic [NUM_CHAINS-1:0] stimulus;

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_stimulus
    logic shifted;

    assign shifted = ring_q[TAPS[chain][0]] ^ ring_q[TAPS[chain][1]] ^ ring_q[TAPS[chain][2]];

    if (chain < NUM_CHANNELS) begin : g_head
      assign stimulus[chain] = bypass_q ? beat.step_data[chain] : shifted;
    end else begin : g_tail
      assign stimulus[chain] = bypass_q ? resp.chain_out[chain-NUM_CHANNELS] : shifted;
    end
  end

  // With one chain per channel no chain is fed from another
  if (NUM_CHAINS == NUM_CHANNELS) begin : g_no_tail
    logic unused_chain_out;
    assign unused_chain_out = ^resp.chain_out;
  end

  // ==========================================================================
  // Scan-in registers
  // ==========================================================================

  logic [NUM_CHAINS-1:0] scan_in_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || resp.run_start) begin
      scan_in_q <= '0;
    end else if (clk.shift_pulse) begin
      scan_in_q <= stimulus;
    end
  end

  assign scan_in_o = scan_in_q;

endmodule
