// ============================================================================
// t_tag_wrap.sv : a stale image never runs when the epoch tag comes round
// ============================================================================

module t_tag_wrap #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned TAGS = 16;
  localparam int unsigned STALE = 2;
  localparam int unsigned FRESH = 0;
  localparam int unsigned BUSY_CORE = NUM_CORES - 1;
  localparam int unsigned WINDOW = 4000;

  // An empty epoch closes complete within a few ring round trips
  localparam longint unsigned EMPTY_CLOSE = 5000;
  localparam longint unsigned EPOCH_LIMIT = 400_000;
  localparam longint unsigned NEVER = 64'd1_000_000_000;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                  lib_path;
  cist_tb_core_cfg        busy;
  logic            [31:0] value;
  logic            [ 3:0] stale_tag;
  int unsigned            runs_before;
  int unsigned            boots_before   [NUM_CORES];
  int unsigned            verdicts_before[NUM_CORES];
  int unsigned            busy_boots;
  int unsigned            count_start;
  int unsigned            rotation       [$];
  longint unsigned        start;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic disable_descriptor(int unsigned descriptor);
    tb.apb.write(REG_DESC + 16'(16 * descriptor) + 16'd12, 32'h0);
    tb.apb.expect_read(REG_DESC + 16'(16 * descriptor) + 16'd12, {25'd0, DESC_NEW, 4'h0},
                       32'h0000_0071, "descriptor word 3 after disabling");
    tb.desc_expected[descriptor] = DESC_NEW;
  endtask

  task automatic wait_closed(longint unsigned limit, string what);
    start = cycle;
    do begin
      tb.settle(50);
      tb.apb.read(REG_STATUS, value);
    end while (value[0] && cycle - start < limit);
    tb_check(!value[0], $sformatf("STATUS %h %0d cycles after %s", value, limit, what));
  endtask

  task automatic note_counts();
    runs_before = sb.runs.size();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      boots_before[c]    = core_cfg(c).boots;
      verdicts_before[c] = core_cfg(c).verdicts;
    end
  endtask

  // The image is streamed, rotated in and passed by every core but the busy one
  task automatic epoch_with_stale_image();
    tb.install(STALE, STALE);
    rotation = '{STALE};
    tb.program_rotation(rotation);
    tb.disp.grant_from[BUSY_CORE] = NEVER;
    note_counts();
    tb.open_epoch();
    stale_tag = 4'(sb.epoch_tag);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (c == BUSY_CORE) continue;
      start = cycle;
      while (core_cfg(c).verdicts == verdicts_before[c] && cycle - start < EPOCH_LIMIT)
        tb.settle(10);
      tb_check(core_cfg(c).verdicts > verdicts_before[c], $sformatf(
               "core %0d: no verdict on snippet %0d", c, STALE));
    end
    tb.settle(500);
    tb.apb.read(REG_STATUS, value);
    tb_check(value[0] && value[16] && value[15:8] == 8'(STALE), $sformatf(
             "STATUS %h, expected snippet %0d active in an open epoch", value, STALE));
    tb_check(tb.disp_claim_req[BUSY_CORE] && !tb.disp_claim_gnt[BUSY_CORE], $sformatf(
             "core %0d: request %0b grant %0b, expected a request held off by the dispatcher",
             BUSY_CORE,
             tb.disp_claim_req[BUSY_CORE],
             tb.disp_claim_gnt[BUSY_CORE]
             ));

    // Software close; the busy core is not bound, so the close completes
    tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_EPOCH_CLOSE);
    wait_closed(EMPTY_CLOSE, "the software close");
    sb.close_epoch(cist_ref_pkg::CLOSE_SOFTWARE);
    busy_boots = busy.boots;
  endtask

  // No run after the given count on the stale snippet, and none of any
  // snippet that gave no verdict
  task automatic expect_no_stale_run(string what);
    for (int unsigned i = runs_before; i < sb.runs.size(); i++)
      tb_check(sb.runs[i].snippet != STALE, $sformatf(
               "core %0d ran snippet %0d (%s), disabled and not streamed in epoch %0d",
               sb.runs[i].core,
               STALE,
               what,
               sb.runs[i].epoch
               ));
    for (int unsigned c = 0; c < NUM_CORES; c++)
      tb_check(core_cfg(c).boots - boots_before[c] == core_cfg(c).verdicts - verdicts_before[c],
               $sformatf(
               "core %0d: %0d boots and %0d verdicts (%s)",
               c,
               core_cfg(c).boots - boots_before[c],
               core_cfg(c).verdicts - verdicts_before[c],
               what
               ));
  endtask

  task automatic expect_nothing_logged(string what);
    tb.apb.expect_read(REG_LOG_STATUS, 32'h0, 32'hFFFF_00FF, {"LOG_STATUS ", what});
    tb.apb.expect_read(REG_QUAR_LO, 32'h0, 32'hFFFF_FFFF, {"QUAR_LO ", what});
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_tag_wrap", 64'd1616, 64'd4_000_000);
    tb.load_library(lib_path);
    tb.power_on();
    tb.configure(WINDOW);
    busy = core_cfg(BUSY_CORE);

    // ------------------------------------------------------------------------
    // Fifteen empty epochs by software, then the stale tag with a new image
    // ------------------------------------------------------------------------
    epoch_with_stale_image();
    disable_descriptor(STALE);
    note_counts();
    for (int unsigned n = 1; n < TAGS; n++) begin
      tb.open_epoch();
      tb.wait_epoch_closed(EMPTY_CLOSE);
    end
    tb_check(busy.boots == busy_boots, $sformatf(
             "core %0d: booted in an empty epoch", BUSY_CORE));

    tb.install(FRESH, FRESH);
    rotation = '{FRESH};
    tb.program_rotation(rotation);
    tb.open_epoch();
    tb_check(4'(sb.epoch_tag) == stale_tag, $sformatf(
             "epoch tag %0d, expected the stale image's tag %0d again", sb.epoch_tag, stale_tag));
    tb.disp.grant_from[BUSY_CORE] = 0;
    tb.wait_epoch_closed(EPOCH_LIMIT);

    expect_no_stale_run("after the tag came round");
    tb.apb.write(REG_PASS_SEL, {23'd0, 1'b1, 8'(STALE)});
    tb.apb.expect_read(REG_PASS_LO, 32'h0, 32'hFFFF_FFFF, "previous pass map of the stale snippet");
    tb.apb.expect_read(REG_PASS_HI, 32'h0, 32'hFFFF_FFFF, "previous pass map of the stale snippet");
    tb_check(busy.boots > busy_boots, $sformatf(
             "core %0d: never ran once it was idle", BUSY_CORE));
    tb_check(sb.model.pass_row(FRESH, 1'b1) == sb.model.core_mask(), $sformatf(
             "reference model: snippet %0d passed on %h only",
             FRESH,
             sb.model.pass_row(
                 FRESH, 1'b1
             )
             ));
    tb.check_results();

    // ------------------------------------------------------------------------
    // Automatic epochs with every descriptor disabled
    // ------------------------------------------------------------------------
    disable_descriptor(FRESH);
    epoch_with_stale_image();
    disable_descriptor(STALE);
    tb.check_results();
    note_counts();
    tb.apb.read(REG_EPOCH_COUNT, value);
    count_start = value;
    tb.disp.grant_from[BUSY_CORE] = 0;
    tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_EPOCH_AUTO);

    // Two turns of the tag
    start = cycle;
    do begin
      tb.settle(500);
      tb.apb.read(REG_EPOCH_COUNT, value);
    end while (value - count_start < 2 * TAGS && cycle - start < EPOCH_LIMIT);
    tb_check(value - count_start >= 2 * TAGS, $sformatf(
             "%0d automatic epochs in %0d cycles", value - count_start, EPOCH_LIMIT));
    tb.apb.write(REG_CTRL, 32'h0);
    wait_closed(EMPTY_CLOSE, "TEST_EN was cleared");

    expect_no_stale_run("under automatic epochs");
    tb_check(busy.boots == busy_boots, $sformatf(
             "core %0d: %0d runs under automatic epochs with every descriptor disabled",
             BUSY_CORE,
             busy.boots - busy_boots
             ));
    expect_nothing_logged("after the automatic epochs");
    tb.finish();
  end

endmodule
