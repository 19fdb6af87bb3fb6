// ============================================================================
// t_lbist_registers.sv : register map, access rules, locking and refused starts
// ============================================================================

module t_lbist_registers #(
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

  localparam int MASK_WORDS = (NUM_CHAINS + 31) / 32;
  localparam logic [31:0] DOMAIN_BITS = 32'((1 << NUM_DOMAINS) - 1);
  localparam logic [31:0] CAPTURE_RESET = (DOMAIN_BITS << 8) | 32'h1;
  localparam logic [31:0] LEN_FIELD = 32'((1 << CHAIN_LEN_W) - 1);

  // Locked registers with a legal value that differs from their reset value,
  // followed by every CHAIN_MASK word of the configuration
  localparam int NUM_FIXED_LOCKED = 16;
  localparam int NUM_LOCKED = NUM_FIXED_LOCKED + MASK_WORDS;
  localparam logic [11:0] FIXED_LOCKED_ADDR[NUM_FIXED_LOCKED] = '{
      REG_MODE,
      REG_CHAIN_LEN,
      REG_PATTERN_COUNT,
      REG_SHIFT_DIV,
      REG_SETTLE,
      REG_RESET_WIDTH,
      REG_CAPTURE,
      REG_INIT_BEATS,
      REG_TEST_POINT,
      REG_SNAP_CFG,
      REG_PRPG_SEED_LO,
      REG_PRPG_SEED_HI,
      REG_MISR_SEED_LO,
      REG_MISR_SEED_HI,
      REG_GOLDEN_LO,
      REG_GOLDEN_HI
  };

  function automatic logic [11:0] locked_addr(int index);
    if (index < NUM_FIXED_LOCKED) return FIXED_LOCKED_ADDR[index];
    return REG_CHAIN_MASK + 12'(4 * (index - NUM_FIXED_LOCKED));
  endfunction

  cist_lbist_tb_apb            apb;
  cist_lbist_tb_run_cfg        cfg;
  logic                 [31:0] status;
  logic                 [31:0] value;
  logic                 [31:0] held_value[NUM_LOCKED];
  longint                      edge_seen;

  // Request stays low for a while after a refused or ignored command
  task automatic expect_no_request(string what);
    longint from;
    from = tb.env.now_edge();
    tb.env.cycles(12);
    for (longint e = from + 1; e < tb.env.now_edge(); e++)
      tb_check(!tb.env.trace.at(e).req, $sformatf("%s: request at edge %0d", what, e));
  endtask

  task automatic expect_refused_start(string what);
    tb.env.start(1'b1);
    expect_no_request(what);
    apb.read(REG_STATUS, status);
    tb_check(!status[ST_BUSY] && status[3:1] == 0, $sformatf(
             "%s: STATUS %h after a refused START", what, status));
  endtask

  initial begin
    tb.begin_test("t_lbist_registers", 64'd53);
    tb.env.power_on();
    apb = tb.env.apb;

    // ------------------------------------------------------------------------
    // Reset values
    // ------------------------------------------------------------------------
    apb.expect_read(REG_ID, ID_VALUE, '1, "ID");
    apb.expect_read(REG_VERSION, VERSION_VALUE, '1, "VERSION");
    apb.expect_read(REG_CMD, 32'h0, '1, "CMD");
    apb.expect_read(REG_STATUS, 32'h200, '1, "STATUS");
    apb.expect_read(REG_MODE, 32'h0, '1, "MODE");
    apb.expect_read(REG_CHAIN_LEN, 32'h0, '1, "CHAIN_LEN");
    apb.expect_read(REG_PATTERN_COUNT, 32'h0, '1, "PATTERN_COUNT");
    apb.expect_read(REG_SHIFT_DIV, 32'h0, '1, "SHIFT_DIV");
    apb.expect_read(REG_SETTLE, 32'h2, '1, "SETTLE");
    apb.expect_read(REG_RESET_WIDTH, 32'h8, '1, "RESET_WIDTH");
    apb.expect_read(REG_CAPTURE, CAPTURE_RESET, '1, "CAPTURE");
    apb.expect_read(REG_INIT_BEATS, 32'h0, '1, "INIT_BEATS");
    apb.expect_read(REG_TEST_POINT, 32'h0, '1, "TEST_POINT");
    apb.expect_read(REG_SNAP_CFG, 32'h0, '1, "SNAP_CFG");
    apb.expect_read(REG_SNAP_POP, 32'h0, '1, "SNAP_POP");
    apb.expect_read(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS");
    apb.expect_read(REG_IRQ_ENABLE, 32'h0, '1, "IRQ_ENABLE");
    apb.expect_read(REG_SNAP_LO, 32'h0, '1, "SNAP_LO");
    apb.expect_read(REG_SNAP_HI, 32'h0, '1, "SNAP_HI");
    apb.expect_read(REG_SIG_LO, 32'h0, '1, "SIG_LO");
    apb.expect_read(REG_SIG_HI, 32'h0, '1, "SIG_HI");
    for (logic [11:0] a = REG_PRPG_SEED_LO; a <= REG_GOLDEN_HI; a += 4)
    apb.expect_read(a, 32'h0, '1, $sformatf("seed or golden at %h", a));
    for (int w = 0; w < MASK_WORDS; w++)
    apb.expect_read(REG_CHAIN_MASK + 12'(4 * w), 32'h0, '1, $sformatf("CHAIN_MASK[%0d]", w));
    tb_check(tb.bus.irq === 1'b0, "irq_o high after reset");

    // ------------------------------------------------------------------------
    // Refused accesses change nothing
    // ------------------------------------------------------------------------
    for (int i = 0; i < NUM_LOCKED; i++) apb.read(12'h044 + 12'(i % 2) * 12'h14, value, 1'b1);
    apb.read(12'h07C, value, 1'b1);
    apb.read(REG_CHAIN_MASK + 12'(4 * MASK_WORDS), value, 1'b1);
    apb.read(12'hFFC, value, 1'b1);
    apb.write(12'h044, 32'h1, 1'b1);
    apb.write(12'h078, 32'h1, 1'b1);
    apb.write(12'hFFC, 32'h1, 1'b1);
    apb.write(REG_ID, 32'h1, 1'b1);
    apb.write(REG_VERSION, 32'h1, 1'b1);
    apb.write(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
    apb.write(REG_SNAP_LO, 32'h1, 1'b1);
    apb.write(REG_SNAP_HI, 32'h1, 1'b1);
    apb.write(REG_SIG_LO, 32'h1, 1'b1);
    apb.write(REG_SIG_HI, 32'h1, 1'b1);
    apb.expect_read(REG_ID, ID_VALUE, '1, "ID after a write");
    apb.expect_read(REG_STATUS, 32'h200, '1, "STATUS after a write");
    apb.expect_read(REG_SIG_LO, 32'h0, '1, "SIG_LO after a write");

    apb.write(REG_CHAIN_LEN, 32'd5, 1'b1, 4'h1);
    apb.write(REG_CHAIN_LEN, 32'd5, 1'b1, 4'h7);
    apb.write(REG_PRPG_SEED_LO, 32'h1234_5678, 1'b1, 4'hE);
    apb.expect_read(REG_CHAIN_LEN, 32'h0, '1, "CHAIN_LEN after partial strobes");
    apb.expect_read(REG_PRPG_SEED_LO, 32'h0, '1, "PRPG_SEED_LO after partial strobes");

    apb.write(REG_MODE, 32'd3, 1'b1);
    apb.write(REG_SETTLE, 32'd0, 1'b1);
    apb.write(REG_RESET_WIDTH, 32'd3, 1'b1);
    apb.write(REG_RESET_WIDTH, 32'd17, 1'b1);
    apb.write(REG_RESET_WIDTH, 32'd0, 1'b1);
    apb.expect_read(REG_MODE, 32'h0, '1, "MODE after 3");
    apb.expect_read(REG_SETTLE, 32'h2, '1, "SETTLE after 0");
    apb.expect_read(REG_RESET_WIDTH, 32'h8, '1, "RESET_WIDTH after 3, 17 and 0");

    // ------------------------------------------------------------------------
    // Field widths: unused bits ignored on write and read as zero
    // ------------------------------------------------------------------------
    apb.write(REG_MODE, 32'hFFFF_FFF2);
    apb.expect_read(REG_MODE, 32'h2, '1, "MODE field");
    apb.write(REG_MODE, 32'h0);
    apb.write(REG_CHAIN_LEN, ~LEN_FIELD | 32'h5);
    apb.expect_read(REG_CHAIN_LEN, 32'h5, '1, "CHAIN_LEN field");
    apb.write(REG_PATTERN_COUNT, 32'hFF12_3456);
    apb.expect_read(REG_PATTERN_COUNT, 32'h0012_3456, '1, "PATTERN_COUNT field");
    apb.write(REG_SHIFT_DIV, 32'hFFFF_FFF9);
    apb.expect_read(REG_SHIFT_DIV, 32'h9, '1, "SHIFT_DIV field");
    apb.write(REG_SETTLE, 32'hFFFF_FFF1);
    apb.expect_read(REG_SETTLE, 32'h1, '1, "SETTLE field");
    apb.write(REG_SETTLE, 32'd15);
    apb.expect_read(REG_SETTLE, 32'd15, '1, "SETTLE 15");
    apb.write(REG_RESET_WIDTH, 32'hFFFF_FFE4);
    apb.expect_read(REG_RESET_WIDTH, 32'd4, '1, "RESET_WIDTH field");
    apb.write(REG_RESET_WIDTH, 32'd16);
    apb.expect_read(REG_RESET_WIDTH, 32'd16, '1, "RESET_WIDTH 16");
    apb.write(REG_CAPTURE, 32'hFFFF_FF03);
    apb.expect_read(REG_CAPTURE, (DOMAIN_BITS << 8) | 32'h3, '1, "CAPTURE field");
    apb.write(REG_INIT_BEATS, 32'hFFFF_FFFF);
    apb.expect_read(REG_INIT_BEATS, 32'hF, '1, "INIT_BEATS field");
    apb.write(REG_TEST_POINT, 32'hFFFF_FFFF);
    apb.expect_read(REG_TEST_POINT, 32'h1, '1, "TEST_POINT field");
    apb.write(REG_SNAP_CFG, 32'hFFFF_FFFF);
    apb.expect_read(REG_SNAP_CFG, 32'h10F, '1, "SNAP_CFG field");
    apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb.expect_read(REG_IRQ_ENABLE, 32'h1, '1, "IRQ_ENABLE field");
    apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    apb.expect_read(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS write one to an unset bit");
    for (logic [11:0] a = REG_PRPG_SEED_LO; a <= REG_GOLDEN_HI; a += 4) begin
      apb.write(a, {20'hA5C3E, a});
      apb.expect_read(a, {20'hA5C3E, a}, '1, $sformatf("seed or golden at %h", a));
    end
    for (int w = 0; w < MASK_WORDS; w++) begin
      apb.write(REG_CHAIN_MASK + 12'(4 * w), 32'hFFFF_FFFF);
      value = (32 * (w + 1) <= NUM_CHAINS) ? 32'hFFFF_FFFF : 32'((64'h1 << (NUM_CHAINS - 32 * w)) - 1);
      apb.expect_read(REG_CHAIN_MASK + 12'(4 * w), value, '1, $sformatf("CHAIN_MASK[%0d]", w));
    end

    // ------------------------------------------------------------------------
    // Refused and ignored commands
    // ------------------------------------------------------------------------
    cfg           = tb.env.new_cfg();
    cfg.chain_len = 8;
    cfg.patterns  = 3;
    cfg.prpg_seed = 64'h77;
    tb.env.build_partition(cfg);
    tb.env.program_registers(cfg);
    apb.write(REG_IRQ_ENABLE, 32'h0);

    apb.write(REG_CHAIN_LEN, 32'h0);
    expect_refused_start("START with CHAIN_LEN 0");
    apb.write(REG_CHAIN_LEN, 32'd8);
    apb.write(REG_PATTERN_COUNT, 32'h0);
    expect_refused_start("START with PATTERN_COUNT 0");
    apb.write(REG_PATTERN_COUNT, 32'd3);
    apb.write(REG_CAPTURE, 32'h0000_0001);
    expect_refused_start("START with no capture domain");
    apb.write(REG_CAPTURE, cfg.capture_word());

    apb.write(REG_CMD, CMD_ABORT);
    expect_no_request("ABORT while idle");
    apb.write(REG_CMD, CMD_START | CMD_ABORT);
    expect_no_request("START with ABORT while idle");
    apb.expect_read(REG_STATUS, 32'h200, '1, "STATUS after ignored commands");
    apb.expect_read(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after ignored commands");

    // ------------------------------------------------------------------------
    // Locking during a run, never-locked registers, START while busy
    // ------------------------------------------------------------------------
    apb.write(REG_PATTERN_COUNT, 32'd400);
    for (int i = 0; i < NUM_LOCKED; i++) apb.read(locked_addr(i), held_value[i]);
    tb.env.start();
    tb.env.wait_phase(PHASE_LOAD);
    for (int i = 0; i < NUM_LOCKED; i++) begin
      apb.write(locked_addr(i), locked_addr(i) == REG_MODE ? 32'h1 : held_value[i] ^ 32'h1, 1'b1);
      apb.expect_read(locked_addr(i), held_value[i], '1, $sformatf(
                      "locked register %h", locked_addr(i)));
    end
    apb.write(REG_CMD, CMD_START, 1'b1);
    apb.write(REG_IRQ_ENABLE, 32'h1);
    apb.expect_read(REG_IRQ_ENABLE, 32'h1, '1, "IRQ_ENABLE during a run");
    apb.write(REG_IRQ_STATUS, 32'h1);
    apb.write(REG_SNAP_POP, 32'h1);
    apb.read(REG_STATUS, status);
    tb_check(
        status[ST_BUSY] && status[3:1] inside {PHASE_LOAD, PHASE_CAPTURE} && !status[ST_PART_FREE],
        $sformatf("STATUS %h during a run", status));

    // START and ABORT together is an abort
    apb.write(REG_CMD, CMD_START | CMD_ABORT);
    tb.env.wait_idle(status);
    tb_check(
        status[ST_ABORTED] && !status[ST_DONE] && !status[ST_PASS] && !status[ST_FAIL] &&
             status[ST_PART_FREE],
        $sformatf("STATUS %h after START with ABORT", status));
    tb_check(tb.bus.irq === 1'b1, "irq_o low after an aborted run with RUN_END enabled");
    apb.expect_read(REG_IRQ_STATUS, 32'h1, '1, "IRQ_STATUS after abort");
    apb.write(REG_IRQ_ENABLE, 32'h0);
    tb.env.cycles(1);
    tb_check(tb.bus.irq === 1'b0, "irq_o high with RUN_END disabled");
    apb.write(REG_IRQ_STATUS, 32'h1);
    apb.expect_read(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS cleared");

    // ------------------------------------------------------------------------
    // START while the old grant is still high after a release
    // ------------------------------------------------------------------------
    apb.write(REG_PATTERN_COUNT, 32'd2);
    tb.env.system.hold_grant = 1'b1;
    tb.env.start();
    do apb.read(REG_STATUS, status); while (tb.part_req === 1'b1);
    tb.env.cycles(3);
    apb.read(REG_STATUS, status);
    tb_check(status[ST_BUSY] && !status[ST_PART_FREE] && status[3:1] == 0, $sformatf(
             "STATUS %h while the grant is held after the release", status));
    apb.write(REG_CMD, CMD_START, 1'b1);
    apb.write(REG_SETTLE, 32'd3, 1'b1);
    expect_no_request("START while the old grant is high");
    tb_check(tb.part_iso === 1'b1 && tb.part_rst_n === 1'b0,
             "partition expected isolated and in reset while the grant is held");
    tb.env.system.hold_grant = 1'b0;
    do apb.read(REG_STATUS, status); while (!status[ST_PART_FREE]);
    tb_check(status == 32'h0000_0230 || status == 32'h0000_0250, $sformatf(
             "STATUS %h after the grant fell", status));
    tb_check(tb.part_iso === 1'b0 && tb.part_rst_n === 1'b1, "partition not handed back");
    tb.env.start();
    tb.env.wait_idle(status);
    tb_check(status[ST_DONE], $sformatf("STATUS %h after the next run", status));

    tb_finish();
  end

endmodule
