// ============================================================================
// cist_lbist_stream_steps.svh : shared steps of the stream tests
// ============================================================================
// Included inside a test module that names its harness 'tb'.

cist_lbist_ref_stream model;
stream_beat_t beats_in[$];
stream_beat_t beats_out[$];
chain_vec_t header_mask[$];
int header_train[$];
domain_vec_t header_dom[$];

localparam logic [31:0] STATUS_DONE = (32'h1 << ST_DONE) | (32'h1 << ST_PART_FREE);

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
function automatic cist_lbist_tb_run_cfg stream_cfg(mode_e mode, int chain_len, int patterns,
                                                    int init_beats, int settle);
  cist_lbist_tb_run_cfg cfg;
  cfg             = tb.env.new_cfg();
  cfg.mode        = mode;
  cfg.chain_len   = chain_len < cfg.max_len ? chain_len : cfg.max_len;
  cfg.patterns    = patterns;
  cfg.init_beats  = init_beats;
  cfg.settle      = settle;
  cfg.reset_width = tb.env.rng.range(4, 16);
  cfg.train       = tb.env.rng.range(1, 4);
  cfg.domains     = domain_vec_t'(tb.env.rng.range(1, (1 << cfg.num_domains) - 1));
  cfg.vary_lengths(tb.env.rng);
  return cfg;
endfunction

// Per-pattern header contents: masked chains, train and domains at random
function automatic void random_headers(cist_lbist_tb_run_cfg cfg, int mask_percent);
  chain_vec_t mask;
  header_mask.delete();
  header_train.delete();
  header_dom.delete();
  for (int p = 0; p <= cfg.patterns; p++) begin
    mask = '0;
    for (int c = 0; c < cfg.num_chains; c++) mask[c] = tb.env.rng.chance(mask_percent);
    header_mask.push_back(mask);
    header_train.push_back(tb.env.rng.range(1, 4));
    header_dom.push_back(domain_vec_t'(tb.env.rng.below(1 << cfg.num_domains)));
  end
endfunction

// ----------------------------------------------------------------------------
// One run
// ----------------------------------------------------------------------------
// The prediction starts from the partition's cells at the grant edge, because
// the system clocks the partition until then.
task automatic predict_at_grant(cist_lbist_tb_run_cfg cfg);
  while (tb.part_iso !== 1'b1) @(negedge tb.clk);
  model.cells.copy_from(tb.partition.cells);
  model.predict(beats_in, beats_out);
  tb.env.tester.expected.delete();
  tb.env.tester.expected_known.delete();
  foreach (beats_out[n]) begin
    tb.env.tester.expected.push_back(beats_out[n][NUM_CHANNELS-1:0]);
    tb.env.tester.expected_known.push_back(model.known_out[n][NUM_CHANNELS-1:0]);
  end
endtask

task automatic setup_run(cist_lbist_tb_run_cfg cfg);
  tb.env.build_partition(cfg);
  tb.env.program_registers(cfg);
  model = new(cfg);
  model.prepare();
endtask

function automatic longint run_timeout(cist_lbist_tb_run_cfg cfg, int stall_percent, int max_gap);
  longint beats;
  beats = model.beats_per_run();
  return beats + beats * stall_percent * (max_gap + 1) / 25 + (cfg.patterns + 1) * 100 + 2000;
endfunction

// RUN_END is set at the edge after the last output beat is taken, and
// irq_o rises with it
function automatic void check_run_end(string what);
  longint last;
  if (tb.env.tester.take_edge.size() == 0) return;
  last = tb.env.tester.take_edge[$] + tb.bus.edge_count - tb.env.tester.edge_count;
  tb.env.expect_at(last + 1, {what, ": irq_o"}, tb.env.trace.at(last + 1).irq, 1'b0);
  tb.env.expect_at(last + 2, {what, ": irq_o"}, tb.env.trace.at(last + 2).irq, 1'b1);
endfunction

// Pulses on the port trace: every shift pulse at least D after the previous
// pulse and S after scan enable rose, and the model's count of each kind
function automatic void check_pulses(cist_lbist_tb_run_cfg cfg, string what);
  longint g;
  longint rise;
  longint last_pulse;
  longint shifts;
  longint captures;
  longint total;
  cycle_t now;

  g          = tb.env.trace.find_grant(tb.env.start_edge + 1);
  rise       = g + 2;
  last_pulse = g - 100;
  shifts     = 0;
  captures   = 0;
  total      = model.shift_pulses;
  for (longint e = g + 1; e <= tb.env.trace.last_edge() && shifts < total; e++) begin
    now = tb.env.trace.at(e);
    if (!tb.env.trace.at(e - 1).scan_en && now.scan_en) rise = e - 1;
    if (now.pulses == 0) continue;
    if (now.scan_en) begin
      if (e - last_pulse < cfg.divider() || e - rise < cfg.settle)
        tb_error($sformatf(
                 "%s: shift pulse at grant + %0d, %0d after the last pulse and %0d after scan enable rose",
                 what,
                 e - g,
                 e - last_pulse,
                 e - rise
                 ));
      shifts++;
    end else begin
      captures++;
    end
    last_pulse = e;
  end
  tb_check(shifts == total && captures == model.capture_pulses, $sformatf(
           "%s: %0d shift and %0d capture pulses on the ports, model %0d and %0d",
           what,
           shifts,
           captures,
           total,
           model.capture_pulses
           ));
endfunction

// Start with the interrupt enabled, so irq_o marks the end of the run
task automatic start_run();
  tb.env.apb.write(REG_IRQ_ENABLE, 32'h1);
  tb.env.start();
endtask

// Checks at the end of every run: status, interrupt, pulses and outputs
task automatic finish_run(cist_lbist_tb_run_cfg cfg, string what, int errors_before);
  logic [31:0] status;
  tb.env.wait_idle(status);
  tb.env.expect_status(status, STATUS_DONE, what);
  check_run_end(what);
  check_pulses(cfg, what);
  void'(tb.env.tester.compare());
  tb.env.tester.check_latency(1'b0);
  tb_check(tb.env.tester.errors == errors_before, $sformatf("%s: tester errors", what));
  tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
  tb.env.apb.write(REG_IRQ_STATUS, 32'h1);
endtask

// Program, start, stream every beat with the given stalls, wait for the end
// and compare every output beat with the model
task automatic stream_run(cist_lbist_tb_run_cfg cfg, string what, int valid_gap, int ready_gap,
                          int max_gap);
  int errors_before;

  setup_run(cfg);
  model.random_run(header_mask, header_train, header_dom, beats_in);
  beats_out.delete();
  tb.env.tester.load(beats_in, beats_out);
  tb.env.tester.set_stalls(valid_gap, ready_gap, max_gap);
  errors_before = tb.env.tester.errors;

  start_run();
  fork
    predict_at_grant(cfg);
    tb.env.tester.run(run_timeout(cfg, valid_gap + ready_gap, max_gap));
  join
  finish_run(cfg, what, errors_before);
  $display("%s: %s mode %0d I %0d, %0d beats, %0d shift and %0d capture pulses in the model", what,
           cfg.describe(), cfg.mode, cfg.init_beats, beats_in.size(), model.shift_pulses,
           model.capture_pulses);
endtask
