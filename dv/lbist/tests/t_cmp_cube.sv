// ============================================================================
// t_cmp_cube.sv : encoded test cubes loaded into the partition
// ============================================================================

module t_cmp_cube #(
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

  // L, P, I of each run
  // L, P, I of each run. Without initialisation beats the cells near the
  // scan-out end depend on few channel bits, so many cubes cannot be
  // encoded; that run is counted apart from the rate check.
  localparam int NUM_RUNS = 4;
  localparam int RUNS[NUM_RUNS][3] = '{'{40, 7, 8}, '{24, 7, 10}, '{12, 5, 15}, '{16, 7, 0}};

  // The cube of each load, empty where it could not be encoded
  stream_care_t cubes             [$][$];
  int           loads_checked;
  int           care_bits_checked;

  // Every care bit of a load, read from the partition right after the load's
  // last shift pulse (scan enable falls there, the capture comes S later)
  task automatic check_loads(cist_lbist_tb_run_cfg cfg);
    stream_care_t cube           [$];
    logic         scan_en_before;
    int           load;
    int           wrong;
    load           = 0;
    scan_en_before = 1'b0;
    while (load <= cfg.patterns) begin
      @(negedge tb.clk);
      if (scan_en_before === 1'b1 && tb.scan_en === 1'b0) begin
        wrong = 0;
        cube  = cubes[load];
        foreach (cube[n]) begin
          stream_care_t care;
          care = cube[n];
          if (tb.partition.cells.get(care.c, care.i) !== care.v) begin
            wrong++;
            if (wrong <= 5)
              tb_error($sformatf(
                       "load %0d: cell %0d of chain %0d is %b, the cube wants %b",
                       load,
                       care.i,
                       care.c,
                       tb.partition.cells.get(
                           care.c, care.i
                       ),
                       care.v
                       ));
          end
        end
        tb_check(wrong == 0, $sformatf(
                 "load %0d: %0d of %0d care bits wrong", load, wrong, cubes[load].size()));
        if (cubes[load].size() > 0) loads_checked++;
        care_bits_checked += cubes[load].size() - wrong;
        load++;
      end
      scan_en_before = tb.scan_en;
    end
  endtask

  initial begin
    cist_lbist_tb_run_cfg   cfg;
    cist_lbist_cube_encoder encoder;
    stream_care_t           cube            [$];
    stream_beat_t           loaded          [$];
    int                     errors_before;
    int                     care_count;
    int                     tried;
    int                     encoded;
    int                     tried_no_init;
    int                     encoded_no_init;

    tb.begin_test("t_cmp_cube", 64'd31);
    tb.env.power_on();
    tb.env.tester.start();
    tried           = 0;
    encoded         = 0;
    tried_no_init   = 0;
    encoded_no_init = 0;

    for (int r = 0; r < NUM_RUNS; r++) begin
      cfg = stream_cfg(MODE_COMPRESSION, RUNS[r][0], RUNS[r][1], RUNS[r][2], 2);
      random_headers(cfg, 10);
      setup_run(cfg);
      encoder = new(NUM_CHAINS, NUM_CHANNELS, cfg.chain_len, cfg.init_beats, 32'(1 + r));

      // Cubes from an eighth of the limit up to the limit, half the channel bits
      beats_in.delete();
      cubes.delete();
      for (int p = 0; p <= cfg.patterns; p++) begin
        model.pack_header(header_mask[p], header_train[p], header_dom[p], beats_in);
        care_count = encoder.max_care_bits() * (p % 8 + 1) / 8;
        encoder.random_cube(care_count, cfg.lengths, cube);
        if (encoder.encode(cube, loaded)) begin
          cubes.push_back(cube);
        end else begin
          cube.delete();
          cubes.push_back(cube);
          for (int n = 0; n < cfg.init_beats + cfg.chain_len + 2; n++)
          loaded.push_back(stream_beat_t'(encoder.draw()));
        end
        foreach (loaded[n]) beats_in.push_back(loaded[n]);
      end
      if (cfg.init_beats * NUM_CHANNELS >= 64) begin
        tried += encoder.cubes_tried;
        encoded += encoder.cubes_encoded;
      end else begin
        tried_no_init += encoder.cubes_tried;
        encoded_no_init += encoder.cubes_encoded;
      end

      beats_out.delete();
      tb.env.tester.load(beats_in, beats_out);
      tb.env.tester.set_stalls(20, 20, 4);
      errors_before = tb.env.tester.errors;
      start_run();
      fork
        predict_at_grant(cfg);
        tb.env.tester.run(run_timeout(cfg, 40, 4));
        check_loads(cfg);
      join
      finish_run(cfg, $sformatf("run %0d", r), errors_before);
      $display("run %0d: L %0d I %0d, %0d variables, %0d of %0d cubes encoded", r, cfg.chain_len,
               cfg.init_beats, encoder.num_variables(), encoder.cubes_encoded, encoder.cubes_tried);
    end

    // Most cubes must encode; an inconsistent system is not a failure in itself
    $display("MEASURE cube_encoded %0d/%0d", encoded, tried);
    $display("MEASURE cube_encoded_no_init %0d/%0d", encoded_no_init, tried_no_init);
    $display("%0d loads and %0d care bits confirmed in the partition", loads_checked,
             care_bits_checked);
    tb_check(encoded * 10 >= tried * 9, $sformatf("only %0d of %0d cubes encoded", encoded, tried));
    tb_check(loads_checked == encoded + encoded_no_init, $sformatf(
             "%0d loads checked, %0d cubes encoded", loads_checked, encoded + encoded_no_init));
    tb_finish();
  end

endmodule
