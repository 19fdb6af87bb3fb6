// ============================================================================
// t_wrapper_flow.sv : production test through the serial port alone
// ============================================================================

module t_wrapper_flow #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = CORES_PER_CLUSTER * NUM_CLUSTERS;
  localparam real WRCK_HALF = 18.5;
  localparam int unsigned BAD_INDEX = 200;
  localparam int unsigned FAULTY_CORE = NUM_CORES - 2;
  localparam int unsigned WINDOW = 20_000;
  localparam int unsigned POLL_LIMIT = 400;
  localparam int unsigned REFUSAL_LIMIT = 5000;

  localparam logic [3:0] WIR_UNUSED = 4'h7;

  // IMG_WORD capture
  localparam logic [65:0] PUSH_REFUSED = 66'h02;
  localparam logic [65:0] PUSH_FULL = 66'h04;
  localparam logic [65:0] PUSH_LINK_UP = 66'h08;
  localparam logic [65:0] PUSH_MGR_RESET = 66'h10;

  // ==========================================================================
  // Testbench with the wrapper
  // ==========================================================================
  cist_tb_top #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .WRAPPER_EN  (1'b1)
  ) tb ();

  always #(WRCK_HALF) tb.wrck = ~tb.wrck;

  // --------------------------------------------------------------------------
  // Ports that must stay quiet without a host, DRAM or jobs
  // --------------------------------------------------------------------------
  always @(posedge tb.clk) begin
    if (tb.apb_psel) tb_error($sformatf("APB transfer to %h with no host", tb.apb_paddr));
    if (tb.sys_rst_n && tb.lib_ar_valid)
      tb_error($sformatf("library AR %h issued", tb.lib_ar_addr));
    if (tb.sys_rst_n &&
        (tb.net_i_ar_valid | tb.net_d_ar_valid | tb.net_d_aw_valid | tb.net_d_w_valid) != '0)
      tb_error("request on a network port with no job running");
  end

  // ==========================================================================
  // Serial driver
  // ==========================================================================
  `include "cist_wrapper_serial.svh"

  // One register access, polled until DONE with BUSY clear
  task automatic serial_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                               output logic [31:0] rdata, input bit expect_err = 1'b0);
    logic        [65:0] captured;
    int unsigned        polls = 0;
    set_instruction(write ? WIR_REG_WRITE : WIR_REG_READ);
    scan(1'b0, 52, {17'd0, 1'b1, addr, wdata}, captured);
    tb_check(!captured[ACCESS_BUSY], $sformatf("REG_ACCESS busy before the access to %h", addr));
    do begin
      scan(1'b0, 52, {17'd0, 1'b0, addr, wdata}, captured, 1'b0);
      polls++;
    end while (!(captured[ACCESS_DONE] && !captured[ACCESS_BUSY]) && polls < POLL_LIMIT);
    tb_check(captured[ACCESS_DONE] && !captured[ACCESS_BUSY], $sformatf(
             "register access to %h: DONE %0d BUSY %0d after %0d polls",
             addr,
             captured[ACCESS_DONE],
             captured[ACCESS_BUSY],
             polls
             ));
    tb_check(captured[47:32] == addr && !captured[ACCESS_REFUSED], $sformatf(
             "register access to %h: address %h, REFUSED %0d",
             addr,
             captured[47:32],
             captured[ACCESS_REFUSED]
             ));
    tb_check(
        captured[ACCESS_ERROR] == expect_err, $sformatf(
        "register access to %h: ERROR %0d, expected %0d", addr, captured[ACCESS_ERROR], expect_err
        ));
    rdata = captured[31:0];
  endtask

  task automatic serial_write(logic [15:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] unused_data;
    serial_access(1'b1, addr, data, unused_data, expect_err);
  endtask

  task automatic serial_read(input logic [15:0] addr, output logic [31:0] data);
    serial_access(1'b0, addr, 32'h0, data);
  endtask

  task automatic serial_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask,
                               string what);
    logic [31:0] data;
    serial_read(addr, data);
    tb_check((data & mask) === (expected & mask), $sformatf(
             "serial read %h %s: %h, expected %h under mask %h", addr, what, data, expected, mask));
  endtask

  // WBY captures zero and delays WSI by one shift
  task automatic check_bypass(string what);
    logic [65:0] captured;
    logic [ 7:0] pattern = 8'b1011_0010;
    scan(1'b0, 9, 66'(pattern), captured);
    tb_check(captured[8:0] == {pattern, 1'b0}, $sformatf(
             "WBY under %s shifted out %b for %b", what, captured[8:0], pattern));
  endtask

  // Pushes the tokens of one image from the given position, a start of image
  // first. The capture of each IMG_WORD scan shows ACCEPTED on WSO before the
  // first shift, so the token shifted in is chosen there: the next one after an
  // accepted push, the same one again after a refused push. The last scan
  // stops after its capture.
  task automatic push_tokens(input byte unsigned image[$], inout int unsigned position,
                             input bit stop_on_refusal, output int unsigned refusals);
    logic        [65:0] token;
    logic        [65:0] captured;
    logic        [63:0] word;
    int unsigned        total = 1 + image.size() / 8;
    bit                 in_flight = 1'b0;

    refusals = 0;
    set_instruction(WIR_IMG_PUSH);
    forever begin
      push_capture(in_flight, position, refusals);
      if (position == total || refusals > REFUSAL_LIMIT || (stop_on_refusal && refusals > 0)) break;

      if (position == 0) begin
        token = {2'd2, 64'h0};
      end else begin
        for (int i = 7; i >= 0; i--) word = {word[55:0], image[8*(position-1)+i]};
        token = {2'd1, word};
      end
      push_shift(token, captured);
      tb_check((captured & PUSH_MGR_RESET) == '0, "MGR_RESET set during an image push");
      in_flight = 1'b1;
    end
    tb_check(refusals <= REFUSAL_LIMIT, $sformatf(
             "image push stopped after %0d refusals at token %0d", refusals, position));
  endtask

  task automatic img_word_status(output logic [65:0] captured);
    set_instruction(WIR_IMG_PUSH);
    scan(1'b0, 66, '0, captured, 1'b0);
  endtask

  // ==========================================================================
  // Expected sequencer choices
  // ==========================================================================
  // The sequencer picks the next image when the standby buffers come free,
  // which follows the end of the previous push by a few cycles and comes
  // before any run of the window just opened can report.
  int unsigned       rotation      [  $];
  int unsigned       rotation_next;
  logic        [2:0] status_of     [256];
  bit                used          [256];

  function automatic bit can_run(int unsigned descriptor);
    return (status_of[descriptor] == DESC_NEW || status_of[descriptor] == DESC_GOOD) &&
        sb.model.need_mask(8'(descriptor)) != '0;
  endfunction

  // Next descriptor to be fetched, or -1 when the epoch closes complete
  function automatic int pick_next();
    int unsigned descriptor;
    while (sb.model.retry_count() > 0) begin
      descriptor = sb.model.retry_head();
      if (can_run(descriptor)) begin
        void'(sb.model.retry_pop());
        return int'(descriptor);
      end
      sb.model.retry_drop();
    end
    for (int unsigned n = 0; n < rotation.size(); n++) begin
      descriptor    = rotation[rotation_next];
      rotation_next = (rotation_next + 1) % rotation.size();
      if (can_run(descriptor)) return int'(descriptor);
    end
    return -1;
  endfunction

  // ==========================================================================
  // Steps
  // ==========================================================================
  string                  lib_path;
  cist_tb_core_cfg        faulty;
  cist_tb_snippet         snippets        [int unsigned];
  byte unsigned           pushed_image    [$];
  int                     next_descriptor;
  int                     following;
  int unsigned            position;
  int unsigned            refusals;
  int unsigned            total_refusals;
  int unsigned            pushes;
  longint unsigned        start_cycle;
  logic            [31:0] value;
  logic            [63:0] in_service;
  logic            [63:0] passed;
  logic            [15:0] wrapper_status;
  logic            [65:0] captured;

  task automatic power_on();
    tb.power_on();

    // At least four WRCK edges with the wrapper reset low
    tb.wrst_n = 1'b0;
    repeat (6) @(negedge tb.wrck);
    tb.wrst_n   = 1'b1;
    instruction = WIR_BYPASS;
  endtask

  task automatic write_descriptor(int unsigned descriptor, cist_tb_snippet snippet);
    logic [15:0] base = REG_DESC + 16'(16 * descriptor);
    logic [39:0] addr = image_addr(descriptor);
    logic [31:0] length_word = {3'b000, 13'(snippet.length), 8'h00, addr[39:32]};
    serial_write(base, addr[31:0]);
    serial_write(base + 16'd4, length_word);
    serial_write(base + 16'd8, snippet.crc);
    serial_write(base + 16'd12, 32'h1);
    serial_expect(base, addr[31:0], 32'hFFFF_FFFF, "descriptor word 0");
    serial_expect(base + 16'd4, length_word, 32'h1FFF_00FF, "descriptor word 1");
    serial_expect(base + 16'd8, snippet.crc, 32'hFFFF_FFFF, "descriptor word 2");
    serial_expect(base + 16'd12, {25'd0, DESC_NEW, 4'h1}, 32'h0000_0071, "descriptor word 3");
    used[descriptor]      = 1'b1;
    status_of[descriptor] = DESC_NEW;
  endtask

  // --------------------------------------------------------------------------
  // Results read through the wrapper against the reference model
  // --------------------------------------------------------------------------
  task automatic check_log();
    logic                     [31:0] status;
    logic                     [31:0] meta;
    logic                     [31:0] counts;
    logic                     [31:0] signature_low;
    logic                     [31:0] signature_high;
    logic                     [31:0] cycles;
    int unsigned                     entries;
    bit                              found;
    run_record_t                     run;
    cist_ref_pkg::log_entry_t        expected       [$];

    expected = sb.model.log;
    serial_read(REG_LOG_STATUS, status);
    entries = status[7:0];
    tb_check(entries == expected.size() && status[31:16] == 16'(sb.model.log_lost), $sformatf(
             "LOG_STATUS %h, expected %0d entries and %0d lost",
             status,
             expected.size(),
             sb.model.log_lost
             ));
    for (int unsigned i = 0; i < entries; i++) begin
      serial_read(REG_LOG_META, meta);
      serial_read(REG_LOG_COUNTS, counts);
      serial_read(REG_LOG_SIG_LO, signature_low);
      serial_read(REG_LOG_SIG_HI, signature_high);
      serial_read(REG_LOG_CYCLES, cycles);
      serial_write(REG_LOG_POP, 32'h1);
      found = 1'b0;
      foreach (expected[j]) begin
        if (expected[j].core == meta[5:0] && expected[j].snippet == meta[13:6] &&
            expected[j].epoch == meta[17:14] && expected[j].cause == meta[19:18] &&
            expected[j].cls == meta[21:20] &&
            expected[j].signature == {signature_high, signature_low}) begin
          found = 1'b1;
          expected.delete(j);
          break;
        end
      end
      tb_check(found, $sformatf(
               "log entry %h with signature %h not predicted", meta, {signature_high, signature_low}
               ));
      if (found && sb.find_run(
              meta[5:0],
              meta[13:6],
              meta[17:14],
              cause_e'(meta[19:18]),
              {signature_high, signature_low},
              run
          )) begin
        tb_check(
            counts[19:0] == run.retired[19:0], $sformatf(
            "log entry of core %0d: %0d retired, expected %0d", run.core, counts[19:0], run.retired
            ));
        tb_check(
            cycles[21:0] != 0 && cycles[21:0] <= run.cycle_limit[21:0], $sformatf(
            "log entry of core %0d: %0d cycles, limit %0d", run.core, cycles[21:0], run.cycle_limit
            ));
      end
    end
    foreach (expected[j])
      tb_error($sformatf(
               "predicted log entry core %0d snippet %0d class %0d missing",
               expected[j].core,
               expected[j].snippet,
               expected[j].cls
               ));
    sb.model.log.delete();
    serial_expect(REG_LOG_STATUS, 32'h0, 32'h0000_00FF, "LOG_STATUS after draining");
    serial_expect(REG_LOG_META, 32'h0, 32'hFFFF_FFFF, "LOG_META of an empty log");
  endtask

  task automatic check_bitmaps();
    logic [31:0] low;
    logic [31:0] high;
    for (int unsigned d = 0; d < 256; d++) begin
      if (!used[d]) continue;
      serial_write(REG_PASS_SEL, {23'd0, 1'b1, 8'(d)});
      serial_read(REG_PASS_LO, low);
      serial_read(REG_PASS_HI, high);
      tb_check({high, low} == sb.model.pass_row(8'(d), 1'b1), $sformatf(
               "previous pass bitmap of snippet %0d: %h, expected %h",
               d,
               {
                 high, low
               },
               sb.model.pass_row(
                   8'(d), 1'b1
               )
               ));
    end
  endtask

  task automatic check_quarantine();
    logic [31:0] low;
    logic [31:0] high;
    serial_read(REG_QUAR_LO, low);
    serial_read(REG_QUAR_HI, high);
    tb_check({high, low} == sb.model.quarantine_mask(), $sformatf(
             "quarantine %h, expected %h", {high, low}, sb.model.quarantine_mask()));
    tb_check(tb.disp_eligible == NUM_CORES'(sb.model.eligible_mask()), $sformatf(
             "eligible %h, expected %h", tb.disp_eligible, sb.model.eligible_mask()));
  endtask

  task automatic check_descriptors();
    logic [31:0] word;
    for (int unsigned d = 0; d < 256; d++) begin
      if (!used[d]) continue;
      serial_read(REG_DESC + 16'(16 * d) + 16'd12, word);
      tb_check(word[6:4] == status_of[d], $sformatf(
               "descriptor %0d status %0d, expected %0d", d, word[6:4], status_of[d]));
    end
  endtask

  task automatic check_irq();
    logic [31:0] status;
    serial_read(REG_IRQ_STATUS, status);
    tb_check(status[6:0] == sb.model.irq_status[6:0], $sformatf(
             "IRQ_STATUS %h, expected %h", status, sb.model.irq_status));
    tb_check(tb.irq == |status[6:0], $sformatf("tb.irq %0d with IRQ_STATUS %h", tb.irq, status));
    serial_write(REG_IRQ_STATUS, status);
    serial_expect(REG_IRQ_STATUS, 32'h0, 32'h7F, "IRQ_STATUS after clearing");
    sb.model.irq_clear(status);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    test_name = "t_wrapper_flow";
    base_seed = 64'd1500;
    fork
      begin
        while (cycle < 64'd3_000_000) @(posedge tb.clk);
        tb_error("watchdog: 3000000 cycles");
        tb.finish();
      end
    join_none

    // Three snippets, and a copy of one that is pushed with a flipped bit
    snippet_library = new();
    if (!snippet_library.load(lib_path)) begin
      tb_error("library did not load");
      tb_finish();
    end
    sb = new(NUM_CORES);
    for (int unsigned n = 0; n < 3; n++) begin
      automatic int unsigned index = snippet_library.nth(n);
      snippets[index] = snippet_library.find(index);
      sb.model.set_golden(8'(index), snippets[index].golden);
    end
    snippets[BAD_INDEX] = snippet_library.find(snippet_library.nth(1)).clone(BAD_INDEX);
    foreach (snippets[d]) if (d != BAD_INDEX) rotation.push_back(d);
    rotation.insert(2, BAD_INDEX);

    // Stuck write-back bit on one core, a first failure and then a permanent one
    faulty                 = core_cfg(FAULTY_CORE);
    faulty.fault.kind      = FAULT_STUCK;
    faulty.fault.bit_index = 62;
    faulty.fault.bit_value = 1'b1;

    power_on();

    // Bypass after reset and under an unused code
    check_bypass("the reset instruction");
    set_instruction(WIR_UNUSED);
    check_bypass("an unused code");

    // Identity and wrapper state after reset
    start_cycle = cycle;
    do begin
      read_status(wrapper_status);
    end while ((wrapper_status & LINK_UP) == 0 && cycle - start_cycle < 2000);
    tb_check(wrapper_status == IDLE, $sformatf(
             "wrapper STATUS %h after reset, expected DRAINED, MGR_UP and LINK_UP", wrapper_status
             ));
    serial_expect(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
    serial_expect(REG_PARAMS, {15'd0, 1'b1, 8'd4, 8'(NUM_CLUSTERS)}, 32'hFFFF_FFFF, "PARAMS");
    serial_expect(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL");
    serial_write(16'h003C, 32'h1, 1'b1);

    // Configuration
    serial_write(REG_TEST_BASE_LO, TEST_BASE[31:0]);
    serial_write(REG_TEST_BASE_HI, 32'(TEST_BASE[39:32]));
    serial_write(REG_SCR_BASE_LO, SCR_BASE[31:0]);
    serial_write(REG_SCR_BASE_HI, 32'(SCR_BASE[39:32]));
    serial_write(REG_WINDOW_LEN, WINDOW);
    serial_write(REG_IRQ_ENABLE, 32'h7F);
    serial_expect(REG_TEST_BASE_LO, TEST_BASE[31:0], 32'hFFFF_FFFF, "TEST_BASE_LO");
    serial_expect(REG_SCR_BASE_LO, SCR_BASE[31:0], 32'hFFFF_FFFF, "SCR_BASE_LO");
    serial_expect(REG_WINDOW_LEN, WINDOW, 32'hFFFF_FFFF, "WINDOW_LEN");
    foreach (snippets[d]) write_descriptor(d, snippets[d]);
    foreach (rotation[i]) serial_write(REG_ROT_TABLE + 16'(4 * i), rotation[i]);
    serial_write(REG_ROT_LEN, rotation.size());
    serial_expect(REG_ROT_LEN, rotation.size(), 32'hFFFF_FFFF, "ROT_LEN");
    foreach (rotation[i]) begin
      serial_expect(REG_ROT_TABLE + 16'(4 * i), rotation[i], 32'hFFFF_FFFF, "rotation entry");
    end

    // Images from the wrapper. The first image fills the crossing before the
    // open, while nothing takes its tokens.
    serial_write(REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC);
    serial_expect(REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC, 32'hFFFF_FFFF, "CTRL with IMG_SRC");
    next_descriptor = pick_next();
    pushed_image = snippets[next_descriptor].image;
    position = 0;
    push_tokens(pushed_image, position, 1'b1, refusals);
    tb_check(position == 5 && refusals == 1, $sformatf(
             "%0d tokens taken before the first refusal, expected 5", position));
    img_word_status(captured);
    tb_check(captured == (PUSH_REFUSED | PUSH_FULL | PUSH_LINK_UP), $sformatf(
             "IMG_WORD %h with the crossing full, expected REFUSED, FULL and LINK_UP", captured));
    read_status(wrapper_status);
    tb_check(wrapper_status == (PUSH_REF | FULL | DONE | MGR_UP | LINK_UP), $sformatf(
             "wrapper STATUS %h with the crossing full, expected PUSH_REF and FULL", wrapper_status
             ));
    set_instruction(WIR_STATUS);
    scan(1'b0, 16, 66'(PUSH_REF), captured);
    read_status(wrapper_status);
    tb_check(wrapper_status == (FULL | DONE | MGR_UP | LINK_UP), $sformatf(
             "wrapper STATUS %h after clearing PUSH_REF", wrapper_status));

    // Epoch
    serial_write(REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC | CTRL_EPOCH_OPEN);
    sb.open_epoch();
    serial_expect(REG_STATUS, {24'd0, 4'(sb.epoch_tag), 3'b000, 1'b1}, 32'h0000_00F1,
                  "STATUS after the open");

    // Each image when the sequencer wants it
    while (next_descriptor >= 0) begin
      push_tokens(pushed_image, position, 1'b0, refusals);
      pushes++;
      total_refusals += refusals;
      $display("pushed descriptor %0d at cycle %0d, %0d refused pushes", next_descriptor, cycle,
               refusals);
      status_of[next_descriptor] = next_descriptor == BAD_INDEX ? DESC_CRC_ERR : DESC_GOOD;
      following = pick_next();

      if (next_descriptor == BAD_INDEX) begin
        sb.model.image_bad();
        serial_expect(REG_DESC + 16'(16 * BAD_INDEX) + 16'd12, {25'd0, DESC_CRC_ERR, 4'h1},
                      32'h0000_0071, "descriptor with the corrupted image");
      end else if (following >= 0) begin
        // The last image may see the epoch close before STATUS is read
        start_cycle = cycle;
        do begin
          serial_read(REG_STATUS, value);
        end while (!(value[16] && value[15:8] == 8'(next_descriptor)) &&
                   cycle - start_cycle < 4 * WINDOW);
        tb_check(value[16] && value[15:8] == 8'(next_descriptor) && value[0], $sformatf(
                 "STATUS %h after the push of descriptor %0d", value, next_descriptor));
      end
      next_descriptor = following;
      if (next_descriptor >= 0) begin
        pushed_image = snippets[next_descriptor].image;
        if (next_descriptor == BAD_INDEX) pushed_image[40] ^= 8'h01;
        position = 0;
      end
    end

    // The epoch closes complete without further images
    start_cycle = cycle;
    do begin
      serial_read(REG_STATUS, value);
    end while (value[0] && cycle - start_cycle < 8 * WINDOW);
    tb_check(!value[0], $sformatf("epoch still open, STATUS %h", value));
    sb.close_epoch(cist_ref_pkg::CLOSE_COMPLETE);
    $display("epoch closed at cycle %0d after %0d pushes", cycle, pushes);

    // Every core left in service passed every good image
    in_service = sb.model.eligible_mask();
    foreach (snippets[d]) begin
      passed = sb.model.pass_row(8'(d), 1'b1);
      if (d == BAD_INDEX) tb_check(passed == '0, "the corrupted image was run");
      else
        tb_check((passed & in_service) == in_service, $sformatf(
                 "reference model: snippet %0d passed on %h only", d, passed));
    end
    tb_check(sb.model.quarantine_mask() == 64'(1) << FAULTY_CORE, $sformatf(
             "reference model: quarantine %h after a stuck bit on core %0d",
             sb.model.quarantine_mask(),
             FAULTY_CORE
             ));

    // Results through the wrapper
    check_descriptors();
    check_log();
    check_bitmaps();
    check_quarantine();
    check_irq();
    serial_expect(REG_EPOCH_COUNT, 32'd1, 32'hFFFF_FFFF, "EPOCH_COUNT");

    // Sticky bits of the wrapper, then cleared by an update of ones
    read_status(wrapper_status);
    tb_check(wrapper_status == (IDLE | DONE | (total_refusals > 0 ? PUSH_REF : '0)), $sformatf(
             "wrapper STATUS %h at the end, %0d refused pushes", wrapper_status, total_refusals));
    set_instruction(WIR_STATUS);
    scan(1'b0, 16, 66'(STICKY), captured);
    read_status(wrapper_status);
    tb_check(wrapper_status == (IDLE | DONE), $sformatf(
             "wrapper STATUS %h after clearing the sticky bits", wrapper_status));
    tb.finish();
  end

endmodule
