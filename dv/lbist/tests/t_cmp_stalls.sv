// ============================================================================
// t_cmp_stalls.sv : compression and bypass runs under random stalls
// ============================================================================

module t_cmp_stalls #(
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

  // Mode, L, P, I, S, SHIFT_DIV, percent of masked chains, valid gaps, ready
  // gaps, longest gap
  localparam int NUM_SETTINGS = 11;
  localparam int SETTINGS[NUM_SETTINGS][10] = '{
      '{1, 12, 3, 0, 2, 0, 10, 30, 30, 4},
      '{1, 20, 4, 8, 3, 2, 20, 50, 10, 8},
      '{1, 5, 6, 2, 1, 0, 0, 10, 60, 3},
      '{1, 1, 3, 0, 1, 0, 0, 20, 20, 2},
      '{1, 33, 2, 15, 15, 0, 50, 40, 40, 12},
      '{1, 16, 5, 4, 2, 0, 5, 0, 80, 20},
      '{1, 7, 3, 1, 4, 15, 10, 20, 20, 5},
      '{2, 6, 3, 0, 2, 0, 0, 30, 30, 5},
      '{2, 3, 2, 0, 1, 0, 0, 0, 70, 10},
      '{2, 9, 2, 0, 4, 0, 0, 60, 0, 6},
      '{2, 4, 2, 0, 3, 3, 0, 25, 25, 4}
  };

  initial begin
    cist_lbist_tb_run_cfg cfg;

    tb.begin_test("t_cmp_stalls", 64'd21);
    tb.env.power_on();
    tb.env.tester.start();

    for (int s = 0; s < NUM_SETTINGS; s++) begin
      cfg = stream_cfg(mode_e'(SETTINGS[s][0]), SETTINGS[s][1], SETTINGS[s][2], SETTINGS[s][3],
                       SETTINGS[s][4]);
      cfg.shift_div = SETTINGS[s][5];
      random_headers(cfg, SETTINGS[s][6]);
      stream_run(cfg, $sformatf("run %0d", s), SETTINGS[s][7], SETTINGS[s][8], SETTINGS[s][9]);
    end

    tb_finish();
  end

endmodule
