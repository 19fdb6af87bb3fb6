// ============================================================================
// t_lbist_gate_xreset.sv : subsystem control outputs known after reset from X
// ============================================================================

module t_lbist_gate_xreset;
  import cist_lbist_ref_pkg::*;
  import cist_lbist_tb_pkg::*;

  localparam int NUM_CHANNELS = 8;
  localparam realtime PERIOD = 3.0;
  localparam int RESET_EDGES = 8;
  localparam int IDLE_CYCLES = 3000;
  localparam int ACCESS_GAP = 97;

  cist_lbist_tb_top tb ();

  `include "cist_lbist_stream_steps.svh"

  // --------------------------------------------------------------------------
  // Sampling
  // --------------------------------------------------------------------------
  typedef enum int {
    OFF,
    IN_RESET,
    RUNNING
  } watch_e;

  watch_e          watch = OFF;
  string           stage = "reset";
  longint unsigned samples = 0;
  longint unsigned first_unknown   [string];
  longint unsigned unknown_count   [string];
  longint unsigned samples_in_stage[string];

  function automatic void expect_known(string name, logic [1:0] value);
    tb_check(!$isunknown(value), $sformatf(
             "%s: %s is %b at edge %0d", stage, name, value, tb.bus.edge_count));
    if ($isunknown(value)) begin
      if (!first_unknown.exists(name)) first_unknown[name] = tb.bus.edge_count;
      unknown_count[name]++;
    end
  endfunction

  function automatic void expect_value(string name, logic [1:0] value, logic [1:0] expected);
    tb_check(
        value === expected, $sformatf(
        "%s: %s is %b at edge %0d, expected %b", stage, name, value, tb.bus.edge_count, expected));
  endfunction

  // Every control output, in both halves of the clock period. The gated
  // clocks are only seen while clk is high, because they are low in the low
  // half whatever the enable latch holds.
  function automatic void check_outputs(bit clock_high);
    expect_known("part_req_o", 2'(tb.part_req));
    expect_known("part_iso_o", 2'(tb.part_iso));
    expect_known("part_rst_no", 2'(tb.part_rst_n));
    expect_known("scan_en_o", 2'(tb.scan_en));
    expect_known("test_point_en_o", 2'(tb.test_point_en));
    expect_known("part_clk_o", 2'(tb.part_clk));
    expect_known("sin_ready_o", 2'(tb.stream.sin_ready));
    expect_known("sout_valid_o", 2'(tb.stream.sout_valid));
    expect_known("pready_o", 2'(tb.bus.pready));
    expect_known("irq_o", 2'(tb.bus.irq));
    samples++;
    samples_in_stage[stage]++;

    // Values that both resets give from their first edge
    if (watch == IN_RESET) begin
      expect_value("part_req_o", 2'(tb.part_req), 2'b00);
      expect_value("part_iso_o", 2'(tb.part_iso), 2'b00);
      expect_value("part_rst_no", 2'(tb.part_rst_n), 2'b01);
      expect_value("scan_en_o", 2'(tb.scan_en), 2'b00);
      expect_value("test_point_en_o", 2'(tb.test_point_en), 2'b00);
      expect_value("sin_ready_o", 2'(tb.stream.sin_ready), 2'b00);
      expect_value("sout_valid_o", 2'(tb.stream.sout_valid), 2'b00);
      expect_value("pready_o", 2'(tb.bus.pready), 2'b00);
      if (clock_high) expect_value("part_clk_o", 2'(tb.part_clk), 2'(tb.part_clk_en));
    end
  endfunction

  // A quarter period after each edge, once the models and the APB host have
  // driven their inputs
  always @(posedge tb.clk) begin
    #(PERIOD / 4);
    if (watch != OFF) check_outputs(1'b1);
  end

  always @(negedge tb.clk) begin
    #(PERIOD / 4);
    if (watch != OFF) check_outputs(1'b0);
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic idle_with_accesses(int cycles, int round);
    logic [31:0] value;
    for (int done = 0; done < cycles; done += ACCESS_GAP) begin
      tb.env.apb.expect_read(REG_ID, ID_VALUE, '1, "ID");
      tb.env.apb.expect_read(REG_VERSION, VERSION_VALUE, '1, "VERSION");
      tb.env.apb.read(REG_STATUS, value);
      tb.env.apb.write(REG_SETTLE, 32'(1 + (done + round) % 15));
      tb.env.apb.expect_read(REG_SETTLE, 32'(1 + (done + round) % 15), 32'hF, "SETTLE");
      tb.env.cycles(ACCESS_GAP);
    end
  endtask

  initial begin
    cist_lbist_tb_run_cfg cfg;
    cist_lbist_ref_lbist  lbist_model;

    // The harness holds both resets low from time zero. Watching starts in
    // the low half of the first cycle, because the registers take their
    // reset values at edge 1 and the clock gates latch a known enable only
    // in the low half after it.
    tb.begin_test("t_lbist_gate_xreset", 64'd31);
    tb.env.wait_edge(1);
    watch = IN_RESET;
    tb.env.wait_edge(RESET_EDGES);
    @(negedge tb.clk);
    tb.bus.sys_rst_n = 1'b1;
    tb.bus.rst_n     = 1'b1;
    watch            = RUNNING;

    // Idle, with register accesses from the first cycle allowed
    stage            = "idle";
    tb.env.tester.start();
    idle_with_accesses(IDLE_CYCLES, 0);

    // Short LBIST run
    stage           = "lbist run";
    cfg             = tb.env.new_cfg();
    cfg.chain_len   = 12;
    cfg.patterns    = 3;
    cfg.settle      = 2;
    cfg.train       = 2;
    cfg.reset_width = 6;
    cfg.prpg_seed   = 64'h0123_4567_89AB_CDEF;
    cfg.misr_seed   = 64'h1;
    cfg.vary_lengths(tb.env.rng);
    tb.env.run_lbist(cfg, "lbist run", lbist_model);

    // Compression run, then a bypass run, under stalls
    stage = "compression run";
    cfg   = stream_cfg(MODE_COMPRESSION, 10, 3, 2, 2);
    random_headers(cfg, 10);
    stream_run(cfg, "compression run", 20, 20, 4);

    stage = "bypass run";
    cfg   = stream_cfg(MODE_BYPASS, 6, 2, 0, 2);
    random_headers(cfg, 0);
    stream_run(cfg, "bypass run", 20, 20, 4);

    stage = "idle after runs";
    idle_with_accesses(IDLE_CYCLES, 1);
    watch = OFF;

    foreach (samples_in_stage[name]) $display("samples in %s: %0d", name, samples_in_stage[name]);
    foreach (first_unknown[name])
    $display(
        "unknown: %s from edge %0d, in %0d samples", name, first_unknown[name], unknown_count[name]
    );
    $display("MEASURE xreset_edges %0d samples %0d", tb.bus.edge_count, samples);
    tb_finish();
  end

endmodule
