// ============================================================================
// t_close_wrapper_wait.sv : epoch close while the fetch waits for the wrapper
// ============================================================================

module t_close_wrapper_wait #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = CORES_PER_CLUSTER * NUM_CLUSTERS;
  localparam real WRCK_HALF = 14.5;
  localparam int unsigned DESCRIPTOR = 3;
  localparam int unsigned WINDOW = 4000;
  localparam int unsigned REFUSAL_LIMIT = 5000;
  localparam int unsigned PARTIAL_WORDS = 5;
  localparam int unsigned LEFTOVER_WORDS = 3;

  // With no core bound and every verdict in, a close only waits for its
  // command to go round the ring and for the map swap
  localparam longint unsigned CLOSE_BOUND = 1000;
  localparam longint unsigned RUN_LIMIT = 200_000;
  localparam longint unsigned DEADLINE = 160_000;

  localparam logic [31:0] DONE_BIT = 32'h1 << IRQ_EPOCH_DONE;
  localparam logic [31:0] MISSED_BIT = 32'h1 << IRQ_EPOCH_MISSED;
  localparam logic [31:0] IMAGE_BAD_BIT = 32'h1 << IRQ_IMAGE_BAD;

  typedef enum int {
    CLOSE_BY_WRITE,
    CLOSE_BY_TEST_EN,
    CLOSE_BY_DEADLINE,
    CLOSE_AFTER_SOF
  } close_case_e;

  // ==========================================================================
  // Testbench with the wrapper
  // ==========================================================================
  cist_tb_top #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .WRAPPER_EN  (1'b1)
  ) tb ();

  always #(WRCK_HALF) tb.wrck = ~tb.wrck;

  // Images come from the wrapper alone
  always @(posedge tb.clk) begin
    if (tb.sys_rst_n && tb.lib_ar_valid)
      tb_error($sformatf("library AR %h issued with IMG_SRC set", tb.lib_ar_addr));
  end

  `include "cist_wrapper_serial.svh"

  // ==========================================================================
  // Image pushes
  // ==========================================================================
  cist_tb_snippet          snippet;
  logic            [65:0]  tokens      [$];
  int unsigned             rotation    [$];
  logic            [15:0]  wrapper_status;
  logic            [ 31:0] value;
  logic            [ 31:0] ctrl;
  longint unsigned         start;
  longint unsigned         opened_at;
  bit                      still_open;
  int unsigned             boots_at_close[NUM_CORES];
  int unsigned             verdicts_before[NUM_CORES];

  function automatic logic [65:0] sof_token();
    return {2'd2, 64'h0};
  endfunction

  function automatic logic [65:0] word_token(int unsigned word);
    logic [63:0] data;
    for (int i = 7; i >= 0; i--) data = {data[55:0], snippet.image[8*word+i]};
    return {2'd1, data};
  endfunction

  // Pushes the tokens in order. The capture of each IMG_WORD scan shows
  // ACCEPTED on WSO before the first shift, so a refused token is shifted in
  // again. The last scan stops after its capture.
  task automatic push(logic [65:0] list[$]);
    int unsigned        position = 0;
    int unsigned        refusals = 0;
    bit                 in_flight = 1'b0;
    logic        [65:0] shifted_out;

    set_instruction(WIR_IMG_PUSH);
    forever begin
      push_capture(in_flight, position, refusals);
      if (position == list.size() || refusals > REFUSAL_LIMIT) break;

      push_shift(list[position], shifted_out);
      in_flight = 1'b1;
    end
    tb_check(refusals <= REFUSAL_LIMIT, $sformatf(
             "image push stopped after %0d refusals at token %0d", refusals, position));
  endtask

  task automatic push_image();
    tokens.delete();
    tokens.push_back(sof_token());
    for (int unsigned w = 0; w < snippet.length / 8; w++) tokens.push_back(word_token(w));
    push(tokens);
  endtask

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic power_on();
    logic [15:0] status;
    tb.wrst_n = 1'b0;
    tb.power_on();
    repeat (6) @(negedge tb.wrck);
    tb.wrst_n   = 1'b1;
    instruction = WIR_BYPASS;
    start       = cycle;
    do read_status(status); while ((status & LINK_UP) == 0 && cycle - start < 2000);
    tb_check((status & LINK_UP) != 0, $sformatf("wrapper STATUS %h, crossing not up", status));
  endtask

  task automatic note_verdicts();
    for (int unsigned c = 0; c < NUM_CORES; c++) verdicts_before[c] = core_cfg(c).verdicts;
  endtask

  // Every core gives its verdict on the pushed image
  task automatic wait_all_passed(string what);
    start = cycle;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      while (core_cfg(c).verdicts == verdicts_before[c] && cycle - start < RUN_LIMIT)
        tb.settle(10);
      tb_check(core_cfg(c).verdicts > verdicts_before[c], $sformatf(
               "core %0d: no verdict on the pushed image (%s)", c, what));
    end
    tb.settle(500);
  endtask

  // STATUS[0] must clear within the bound after the close event
  task automatic expect_closed(longint unsigned from, longint unsigned bound, string what);
    do begin
      tb.apb.read(REG_STATUS, value);
    end while (value[0] && cycle - from < bound);
    still_open = value[0];
    tb_check(!value[0], $sformatf(
             "epoch still open %0d cycles after %s, STATUS %h", cycle - from, what, value));
  endtask

  task automatic check_descriptor(string what);
    tb.apb.read(REG_DESC + 16'(16 * DESCRIPTOR) + 16'd12, value);
    tb_check(value[6:4] == DESC_GOOD, $sformatf(
             "descriptor %0d status %0d %s, expected GOOD", DESCRIPTOR, value[6:4], what));
    tb.apb.read(REG_IRQ_STATUS, value);
    tb_check((value & IMAGE_BAD_BIT) == 0, $sformatf("IRQ_STATUS %h %s, IMAGE_BAD set", value, what));
  endtask

  task automatic run_case(close_case_e mode, string what);
    $display("case: %s", what);
    power_on();
    tb.configure(WINDOW);
    tb.install(DESCRIPTOR, DESCRIPTOR);
    rotation = '{DESCRIPTOR};
    tb.program_rotation(rotation);
    tb.apb.write(REG_EPOCH_DEADLINE, mode == CLOSE_BY_DEADLINE ? DEADLINE : 0);
    ctrl = CTRL_TEST_EN | CTRL_IMG_SRC;
    tb.apb.write(REG_CTRL, ctrl);
    tb.apb.expect_read(REG_CTRL, ctrl, 32'hFFFF_FFFF, "CTRL with IMG_SRC");

    // The first image is pushed and passed; the fetch then waits for the next
    note_verdicts();
    tb.apb.write(REG_CTRL, ctrl | CTRL_EPOCH_OPEN);
    opened_at = cycle;
    sb.open_epoch();
    push_image();
    wait_all_passed(what);
    tb.apb.read(REG_STATUS, value);
    tb_check(value[0], $sformatf("STATUS %h, epoch closed before the close of %s", value, what));
    check_descriptor("after the first image");
    if (mode == CLOSE_AFTER_SOF) begin
      tokens.delete();
      tokens.push_back(sof_token());
      for (int unsigned w = 0; w < PARTIAL_WORDS; w++) tokens.push_back(word_token(w));
      push(tokens);
      tb.settle(200);
    end

    // Close
    for (int unsigned c = 0; c < NUM_CORES; c++) boots_at_close[c] = core_cfg(c).boots;
    case (mode)
      CLOSE_BY_TEST_EN: begin
        tb.apb.write(REG_CTRL, CTRL_IMG_SRC);
        expect_closed(cycle, CLOSE_BOUND, "TEST_EN was cleared");
        sb.close_epoch(cist_ref_pkg::CLOSE_SOFTWARE);
        tb.apb.write(REG_CTRL, ctrl);
      end
      CLOSE_BY_DEADLINE: begin
        tb_check(cycle < opened_at + DEADLINE, $sformatf(
                 "image passed at %0d, after the deadline at %0d", cycle, opened_at + DEADLINE));
        expect_closed(opened_at, DEADLINE + CLOSE_BOUND, "the open with a deadline");
        sb.close_epoch(cist_ref_pkg::CLOSE_DEADLINE);
        tb.apb.read(REG_IRQ_STATUS, value);
        tb_check((value & MISSED_BIT) != 0, $sformatf(
                 "IRQ_STATUS %h after the deadline, expected EPOCH_MISSED", value));
        tb.apb.write(REG_EPOCH_DEADLINE, 0);
      end
      default: begin
        start = cycle;
        tb.apb.write(REG_CTRL, ctrl | CTRL_EPOCH_CLOSE);
        expect_closed(start, CLOSE_BOUND, "CTRL.EPOCH_CLOSE");
        if (still_open) begin
          tb.apb.write(REG_CTRL, CTRL_IMG_SRC);
          expect_closed(cycle, CLOSE_BOUND, "TEST_EN was cleared after EPOCH_CLOSE");
          tb.apb.write(REG_CTRL, ctrl);
        end
        sb.close_epoch(cist_ref_pkg::CLOSE_SOFTWARE);
      end
    endcase
    if (still_open) return;
    check_descriptor("after the close");
    tb.settle(2000);
    for (int unsigned c = 0; c < NUM_CORES; c++)
      tb_check(core_cfg(c).boots == boots_at_close[c], $sformatf(
               "core %0d: booted after the close of %s", c, what));

    // Words left over after the close wait in the crossing and are dropped
    // by the next fetch before its start of image
    tokens.delete();
    for (int unsigned w = 0; w < LEFTOVER_WORDS; w++)
      tokens.push_back(word_token(snippet.length / 8 - 1 - w));
    push(tokens);
    read_status(wrapper_status);
    tb_check((wrapper_status & DRAINED) == 0, $sformatf(
             "wrapper STATUS %h, the words pushed after the close have gone", wrapper_status));

    // The next epoch takes a fresh image, which ends good and runs
    note_verdicts();
    tb.apb.write(REG_CTRL, ctrl | CTRL_EPOCH_OPEN);
    sb.open_epoch();
    tb.apb.read(REG_STATUS, value);
    tb_check(value[0] && value[7:4] == 4'(sb.epoch_tag), $sformatf(
             "STATUS %h after the second open (%s)", value, what));
    push_image();
    wait_all_passed({what, ", next epoch"});
    check_descriptor("after the next epoch's image");
    start = cycle;
    tb.apb.write(REG_CTRL, ctrl | CTRL_EPOCH_CLOSE);
    expect_closed(start, CLOSE_BOUND, "CTRL.EPOCH_CLOSE in the next epoch");
    sb.close_epoch(cist_ref_pkg::CLOSE_SOFTWARE);
    tb_check(sb.model.pass_row(DESCRIPTOR, 1'b1) == sb.model.core_mask(), $sformatf(
             "reference model: the next epoch's image passed on %h only",
             sb.model.pass_row(DESCRIPTOR, 1'b1)));
    tb.check_log();
    tb.check_bitmaps(1'b1);
    tb.check_quarantine();
    tb.check_irq();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  string lib_path;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_close_wrapper_wait", 64'd1909, 64'd3_000_000);
    tb.load_library(lib_path);
    snippet = snippet_library.find(DESCRIPTOR);

    run_case(CLOSE_BY_WRITE, "EPOCH_CLOSE while waiting for a start of image");
    run_case(CLOSE_BY_TEST_EN, "TEST_EN cleared while waiting for a start of image");
    run_case(CLOSE_BY_DEADLINE, "deadline while waiting for a start of image");
    run_case(CLOSE_AFTER_SOF, "EPOCH_CLOSE after a start of image and some words");
    tb.finish();
  end

endmodule
