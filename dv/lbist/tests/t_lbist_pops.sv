// ============================================================================
// t_lbist_pops.sv : snapshot pops at the edge of a push
// ============================================================================

module t_lbist_pops #(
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

  cist_lbist_tb_run_cfg cfg;

  `include "cist_lbist_tb_pop_steps.svh"

  initial begin
    tb.begin_test("t_lbist_pops", 64'd43);
    tb.env.power_on();

    // Pop taking effect at the push edge, then written at the push edge,
    // each on a FIFO holding one entry, on a full one and on an empty one
    cfg                           = tb.env.new_cfg();
    cfg.chain_len                 = 6;
    cfg.patterns                  = 3;
    cfg.snap_en                   = 1'b1;
    cfg.snap_interval             = 0;
    tb.env.system.grant_delay_min = 5;
    tb.env.system.grant_delay_max = 5;
    measure_push_delay(cfg);
    for (int offset = 0; offset <= 1; offset++) begin
      pop_meets_push(3, 1, offset, {ORDER_NAMES[offset+1], ", one entry"});
      pop_meets_push(SNAP_DEPTH + 1, SNAP_DEPTH, offset, {ORDER_NAMES[offset+1], ", full FIFO"});
      pop_meets_push(3, 0, offset, {ORDER_NAMES[offset+1], ", empty FIFO"});
    end

    tb_finish();
  end

endmodule
