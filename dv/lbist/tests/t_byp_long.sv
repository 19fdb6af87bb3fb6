// ============================================================================
// t_byp_long.sv : bypass at the largest chain length
// ============================================================================

module t_byp_long #(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12,
    parameter int SNAP_DEPTH   = 8
);
  import cist_lbist_ref_pkg::*;
  import cist_lbist_tb_pkg::*;

  cist_lbist_tb_top #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) tb ();

  `include "cist_lbist_stream_steps.svh"

  // Shift pulses on the port trace from the grant edge on
  function automatic longint shift_pulses();
    longint g;
    longint count;
    g     = tb.env.trace.find_grant(tb.env.start_edge + 1);
    count = 0;
    for (longint e = g + 1; e <= tb.env.trace.last_edge(); e++)
    if (tb.env.trace.at(e).pulses != 0 && tb.env.trace.at(e).scan_en) count++;
    return count;
  endfunction

  initial begin
    cist_lbist_tb_run_cfg cfg;
    longint               pulses;

    tb.begin_test("t_byp_long", 64'd121);
    tb.env.power_on();
    tb.env.tester.start();

    // One pattern and the unload pass, each load G * (L + 2) pulses
    cfg = stream_cfg(MODE_BYPASS, (1 << CHAIN_LEN_W) - 1, 1, 0, 2);
    random_headers(cfg, 0);
    stream_run(cfg, "longest bypass", 5, 5, 2);
    pulses = shift_pulses();
    tb_check(pulses == 2 * model.beats_per_pattern(), $sformatf(
             "%0d shift pulses on the ports, expected %0d", pulses, 2 * model.beats_per_pattern()));
    $display("L %0d: %0d pulses per load, %0d shift pulses in all", cfg.chain_len,
             model.beats_per_pattern(), pulses);
    tb_finish();
  end

endmodule
