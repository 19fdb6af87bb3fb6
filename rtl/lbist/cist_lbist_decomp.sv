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
  assign inject_pulse = clk.shift_pulse && (cfg.mode == MODE_COMPRESS);
  assign free_pulse   = clk.shift_pulse && (cfg.mode == MODE_LBIST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_q <= '0;
    end else if (resp.run_start) begin
      ring_q <= (cfg.mode == MODE_LBIST) ? cfg.prpg_seed : '0;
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
  logic                  bypass;

  assign bypass = (cfg.mode == MODE_BYPASS);

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_stimulus
    logic shifted;

    assign shifted = ring_q[TAPS[chain][0]] ^ ring_q[TAPS[chain][1]] ^ ring_q[TAPS[chain][2]];

    if (chain < NUM_CHANNELS) begin : g_head
      assign stimulus[chain] = bypass ? beat.step_data[chain] : shifted;
    end else begin : g_tail
      assign stimulus[chain] = bypass ? resp.chain_out[chain-NUM_CHANNELS] : shifted;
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
