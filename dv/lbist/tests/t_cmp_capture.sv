// ============================================================================
// t_cmp_capture.sv : per-pattern capture control from the header
// ============================================================================

module t_cmp_capture #(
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

  // Train length and domain mask of every pattern, the zero mask included
  localparam int PATTERNS = 10;
  localparam int TRAINS[PATTERNS] = '{1, 2, 3, 4, 1, 4, 2, 3, 2, 1};
  localparam int DOMAINS[PATTERNS] = '{0, 1, 2, 3, 3, 0, 2, 1, 3, 1};

  // Capture pulses between one load's last shift pulse and the next load,
  // checked on the port trace against the header of each pattern
  task automatic check_trains(cist_lbist_tb_run_cfg cfg);
    longint g;
    longint e;
    longint last_shift;
    int     shifts;
    int     pattern;
    int     pulses;
    longint first_capture;
    cycle_t cycle;

    g       = tb.env.trace.find_grant(tb.env.start_edge + 1);
    shifts  = 0;
    pattern = 0;
    for (e = g + 1; e <= tb.env.trace.last_edge() && pattern < cfg.patterns; e++) begin
      cycle = tb.env.trace.at(e);
      if (cycle.pulses != 0 && cycle.scan_en) begin
        shifts++;
        last_shift = e;
        if (shifts < cfg.chain_len + 2) continue;

        // Last shift pulse of load 'pattern': its train follows after S
        shifts        = 0;
        pulses        = 0;
        first_capture = -1;
        for (longint c = e + 1; c <= tb.env.trace.last_edge(); c++) begin
          cycle = tb.env.trace.at(c);
          if (cycle.pulses != 0 && cycle.scan_en) break;
          if (cycle.pulses == 0) continue;
          if (first_capture < 0) first_capture = c;
          tb_check(cycle.pulses == header_dom[pattern] && c == first_capture + pulses, $sformatf(
                   "pattern %0d: capture pulse %b at last shift + %0d",
                   pattern,
                   cycle.pulses[MAX_DOMAINS-1:0],
                   c - last_shift
                   ));
          pulses++;
        end
        if (header_dom[pattern] == 0) begin
          tb_check(pulses == 0, $sformatf(
                   "pattern %0d: %0d pulses with a zero domain mask", pattern, pulses));
        end else begin
          tb_check(pulses == header_train[pattern] && first_capture == last_shift + cfg.settle,
                   $sformatf(
                   "pattern %0d: %0d capture pulses from last shift + %0d, expected %0d from + %0d",
                   pattern,
                   pulses,
                   first_capture - last_shift,
                   header_train[pattern],
                   cfg.settle
                   ));
        end

        // Scan enable low from the last shift pulse to the end of the train
        for (
            longint c = last_shift + 1;
            c <= last_shift + cfg.settle + header_train[pattern] - 1;
            c++
        )
        tb_check(!tb.env.trace.at(c).scan_en, $sformatf(
                 "pattern %0d: scan enable high at last shift + %0d", pattern, c - last_shift));
        tb_check(tb.env.trace.at(last_shift + cfg.settle + header_train[pattern]).scan_en,
                 $sformatf("pattern %0d: scan enable low after the train", pattern));
        pattern++;
      end
    end
    tb_check(pattern == cfg.patterns, $sformatf("%0d of %0d trains found", pattern, cfg.patterns));
  endtask

  initial begin
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;

    tb.begin_test("t_cmp_capture", 64'd51);
    tb.env.power_on();
    tb.env.tester.start();

    for (int settle = 1; settle <= 3; settle += 2) begin
      cfg = stream_cfg(MODE_COMPRESSION, 10, PATTERNS, 2, settle);
      random_headers(cfg, 5);
      for (int p = 0; p < PATTERNS; p++) begin
        header_train[p] = TRAINS[p];
        header_dom[p]   = domain_vec_t'(DOMAINS[p]) & cfg.all_domains();
      end
      stream_run(cfg, $sformatf("S %0d", settle), 20, 20, 4);
      check_trains(cfg);
    end
    tb_finish();
  end

endmodule
