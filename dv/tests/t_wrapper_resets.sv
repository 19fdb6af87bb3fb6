// ============================================================================
// t_wrapper_resets.sv : wrapper and manager resets alone, and collisions
// ============================================================================

module t_wrapper_resets #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = CORES_PER_CLUSTER * NUM_CLUSTERS;
  localparam real WRCK_HALF = 14.5;
  localparam int unsigned WINDOW = 100;
  localparam int unsigned WINDOW_RESET = 8000;
  localparam int unsigned POLL_LIMIT = 400;
  localparam int unsigned CUT_POSITION = 16;
  localparam int unsigned SWEEP = 40;

  // IMG_WORD capture
  localparam logic [4:0] PUSH_REFUSED = 5'h02;
  localparam logic [4:0] PUSH_LINK_UP = 5'h08;
  localparam logic [4:0] PUSH_MGR_RESET = 5'h10;

  // ==========================================================================
  // Testbench with the wrapper
  // ==========================================================================
  cist_tb_top #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .WRAPPER_EN  (1'b1)
  ) tb ();

  always #(WRCK_HALF) tb.wrck = ~tb.wrck;

  // No claim is ever granted, so no core is touched
  initial tb.claims_held = 1'b1;

  // --------------------------------------------------------------------------
  // Port rules under reset
  // --------------------------------------------------------------------------
  always @(posedge tb.clk) begin
    if ((!tb.mgr_rst_n || !tb.sys_rst_n) && tb.apb_pready)
      tb_error("PREADY high while the manager was in reset");
    if (tb.sys_rst_n && tb.lib_ar_valid)
      tb_error($sformatf("library AR %h issued", tb.lib_ar_addr));
  end

  always @(negedge tb.wrck) if (!tb.wrst_n && tb.wso) tb_error("WSO high during the wrapper reset");

  // ==========================================================================
  // Serial driver
  // ==========================================================================
  `include "cist_wrapper_serial.svh"

  // Start of a register access; returns what REG_ACCESS captured before it
  task automatic access_start(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              output logic [65:0] captured);
    set_instruction(write ? WIR_REG_WRITE : WIR_REG_READ);
    scan(1'b0, 52, {17'd0, 1'b1, addr, wdata}, captured);
  endtask

  // Polls REG_ACCESS until DONE with BUSY clear
  task automatic access_wait(output logic [65:0] captured);
    int unsigned polls = 0;
    if (instruction != WIR_REG_WRITE) set_instruction(WIR_REG_READ);
    do begin
      scan(1'b0, 52, '0, captured, 1'b0);
      polls++;
    end while (!(captured[ACCESS_DONE] && !captured[ACCESS_BUSY]) && polls < POLL_LIMIT);
    tb_check(captured[ACCESS_DONE] && !captured[ACCESS_BUSY], $sformatf(
             "register access: DONE %0d BUSY %0d after %0d polls",
             captured[ACCESS_DONE],
             captured[ACCESS_BUSY],
             polls
             ));
  endtask

  task automatic serial_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                               output logic [31:0] rdata, input bit expect_err = 1'b0);
    logic [65:0] captured;
    access_start(write, addr, wdata, captured);
    tb_check(!captured[ACCESS_BUSY], $sformatf("REG_ACCESS busy before the access to %h", addr));
    access_wait(captured);
    tb_check(captured[47:32] == addr && captured[ACCESS_ERROR] == expect_err, $sformatf(
             "register access to %h: address %h, ERROR %0d, expected %0d",
             addr,
             captured[47:32],
             captured[ACCESS_ERROR],
             expect_err
             ));
    rdata = captured[31:0];
  endtask

  task automatic serial_write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] unused_data;
    serial_access(1'b1, addr, data, unused_data);
  endtask

  task automatic serial_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask,
                               string what);
    logic [31:0] data;
    serial_access(1'b0, addr, 32'h0, data);
    tb_check((data & mask) === (expected & mask), $sformatf(
             "serial read %h %s: %h, expected %h under mask %h", addr, what, data, expected, mask));
  endtask

  task automatic clear_sticky();
    logic [65:0] captured;
    set_instruction(WIR_STATUS);
    scan(1'b0, 16, 66'(STICKY), captured);
  endtask

  task automatic expect_status(logic [15:0] expected, logic [15:0] mask, string what);
    logic [15:0] status;
    read_status(status);
    tb_check((status & mask) == (expected & mask), $sformatf(
             "wrapper STATUS %h %s, expected %h under mask %h", status, what, expected, mask));
  endtask

  task automatic wait_link_up(string what);
    logic            [15:0] status;
    longint unsigned        start = cycle;
    do begin
      read_status(status);
    end while ((status & LINK_UP) == 0 && cycle - start < 4000);
    tb_check((status & (LINK_UP | MGR_UP)) == (LINK_UP | MGR_UP), $sformatf(
             "wrapper STATUS %h, crossing still down %s", status, what));
  endtask

  task automatic img_word_status(output logic [65:0] captured);
    set_instruction(WIR_IMG_PUSH);
    scan(1'b0, 66, '0, captured, 1'b0);
  endtask

  // Pushes tokens of one image from the given position, a start of image
  // first, until the limit. ACCEPTED shows on WSO after each capture, before
  // the token of that scan is chosen. The last scan stops after its capture.
  task automatic push_tokens(input byte unsigned image[$], inout int unsigned position,
                             input int unsigned limit, input bit stop_on_refusal,
                             output int unsigned refusals);
    logic [65:0] token;
    logic [65:0] shifted_out;
    logic [63:0] word;
    bit          in_flight = 1'b0;

    refusals = 0;
    set_instruction(WIR_IMG_PUSH);
    forever begin
      push_capture(in_flight, position, refusals);
      if (position == limit || refusals > POLL_LIMIT || (stop_on_refusal && refusals > 0)) break;

      if (position == 0) begin
        token = {2'd2, 64'h0};
      end else begin
        for (int i = 7; i >= 0; i--) word = {word[55:0], image[8*(position-1)+i]};
        token = {2'd1, word};
      end
      push_shift(token, shifted_out);
      in_flight = 1'b1;
    end
    tb_check(refusals <= POLL_LIMIT, $sformatf(
             "image push stopped after %0d refusals at token %0d", refusals, position));
  endtask

  task automatic push_image(cist_tb_snippet snippet);
    int unsigned position = 0;
    int unsigned refusals;
    push_tokens(snippet.image, position, 1 + snippet.length / 8, 1'b0, refusals);
  endtask

  // Low for the given number of WRCK edges with the serial inputs toggling,
  // then released on a falling edge. The driver continues from that edge.
  task automatic wrapper_reset(bit at_edge = 1'b0, int unsigned edges = 6);
    if (!at_edge) @(negedge tb.wrck);
    tb.wrst_n = 1'b0;
    for (int i = 0; i < edges; i++) begin
      tb.wsi           = i[0];
      tb.wr_select_wir = i[1];
      tb.wr_capture    = i == 1;
      tb.wr_shift      = i == 3;
      tb.wr_update     = i == 5;
      @(negedge tb.wrck);
    end
    tb.wsi           = 1'b0;
    tb.wr_select_wir = 1'b0;
    tb.wr_capture    = 1'b0;
    tb.wr_shift      = 1'b0;
    tb.wr_update     = 1'b0;
    tb.wrst_n        = 1'b1;
    instruction      = WIR_BYPASS;
  endtask

  // ==========================================================================
  // Host side
  // ==========================================================================
  string                 lib_path;
  cist_tb_snippet        shortest;
  cist_tb_snippet        images   [int unsigned];
  int unsigned           rotation [$];
  logic           [31:0] value;
  logic           [65:0] captured;

  task automatic power_on();
    tb.power_on();
    wrapper_reset();
    wait_link_up("after power-on");
  endtask

  // Registers, descriptors and rotation over APB, then an epoch on wrapper images
  task automatic start_epoch();
    logic [15:0] base;
    logic [39:0] addr;
    tb.apb.write(REG_WINDOW_LEN, WINDOW);
    tb.apb.write(REG_IRQ_ENABLE, 32'h7F);
    foreach (images[d]) begin
      base = REG_DESC + 16'(16 * d);
      addr = image_addr(d);
      tb.apb.write(base, addr[31:0]);
      tb.apb.write(base + 16'd4, {3'b000, 13'(images[d].length), 8'h00, addr[39:32]});
      tb.apb.write(base + 16'd8, images[d].crc);
      tb.apb.write(base + 16'd12, 32'h1);
    end
    foreach (rotation[i]) tb.apb.write(REG_ROT_TABLE + 16'(4 * i), rotation[i]);
    tb.apb.write(REG_ROT_LEN, rotation.size());
    tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC | CTRL_EPOCH_OPEN);
    tb.apb.expect_read(REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC, 32'hFFFF_FFFF, "CTRL after the open");
    tb.apb.expect_read(REG_STATUS, 32'h1, 32'h1, "STATUS after the open");
  endtask

  task automatic expect_descriptor(int unsigned descriptor, logic [2:0] expected, string what);
    logic            [31:0] word;
    longint unsigned        start = cycle;
    do begin
      tb.apb.read(REG_DESC + 16'(16 * descriptor) + 16'd12, word);
    end while (word[6:4] != expected && cycle - start < 2000);
    tb_check(word[6:4] == expected, $sformatf(
             "descriptor %0d %s: status %0d, expected %0d", descriptor, what, word[6:4], expected));
  endtask

  // The pushed image became the active window
  task automatic expect_window(int unsigned descriptor);
    logic            [31:0] status;
    longint unsigned        start = cycle;
    do begin
      tb.apb.read(REG_STATUS, status);
    end while (!(status[16] && status[15:8] == 8'(descriptor)) && cycle - start < 20 * WINDOW);
    tb_check(status[16] && status[15:8] == 8'(descriptor), $sformatf(
             "STATUS %h, expected the window of descriptor %0d", status, descriptor));
  endtask

  // Host read of ID with its setup phase in the first cycle after the manager
  // reset, which is released here after the given number of cycles
  task automatic manager_release_with_read(int unsigned cycles);
    longint unsigned        release_cycle = cycle + longint'(cycles);
    logic            [31:0] data;
    fork
      begin
        repeat (cycles) @(posedge tb.clk);
        tb.mgr_rst_n <= 1'b1;
      end
      begin
        repeat (cycles - 1) @(posedge tb.clk);
        tb.apb.read(REG_ID, data);
        tb_check(
            data == ID_VALUE && tb.apb.last_waits == 0 && tb.apb.last_done == release_cycle + 2,
            $sformatf(
            "first-cycle read of ID: %h, %0d wait states, done at %0d, released at %0d",
            data,
            tb.apb.last_waits,
            tb.apb.last_done,
            release_cycle
            ));
      end
    join
  endtask

  task automatic expect_manager_reset_values();
    tb.apb.expect_read(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after the manager reset");
    tb.apb.expect_read(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after the manager reset");
    tb.apb.expect_read(REG_WINDOW_LEN, WINDOW_RESET, 32'hFFFF_FFFF, "WINDOW_LEN after the reset");
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF, "EPOCH_COUNT after the reset");
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Wrapper reset in mid-image, first accesses after it
  // --------------------------------------------------------------------------
  task automatic wrapper_reset_in_image(int unsigned good, int unsigned cut, int unsigned after);
    int unsigned position = 0;
    int unsigned refusals;
    logic [31:0] data;

    push_image(images[good]);
    expect_descriptor(good, DESC_GOOD, "pushed whole");
    expect_window(good);

    // The image is cut with a register result held
    push_tokens(images[cut].image, position, CUT_POSITION, 1'b0, refusals);
    serial_expect(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
    wrapper_reset();

    // WIR and APB in the first cycle after the release
    fork
      set_instruction(WIR_REG_READ, 1'b1);
      begin
        tb.apb.read(REG_ID, data);
        tb_check(
            data == ID_VALUE && tb.apb.last_waits == 0, $sformatf(
            "host read of ID after the wrapper reset: %h, %0d wait states", data, tb.apb.last_waits
            ));
      end
    join

    // Results and sticky bits were reset, and the access waits for the crossing
    access_start(1'b0, REG_DESC + 16'(16 * cut) + 16'd12, 32'h0, captured);
    tb_check(captured[51:0] == '0, $sformatf(
             "REG_ACCESS %h after the wrapper reset, expected all zero", captured[51:0]));
    access_wait(captured);
    tb_check(!captured[ACCESS_ERROR] && captured[6:4] == DESC_AXI_ERR, $sformatf(
             "cut image: ERROR %0d, descriptor status %0d, expected AXI_ERR",
             captured[ACCESS_ERROR],
             captured[6:4]
             ));
    expect_status(IDLE | DONE, '1, "after the wrapper reset");
    tb.apb.expect_read(REG_IRQ_STATUS, 32'h4, 32'h4, "IMAGE_BAD after the cut image");
    tb.apb.write(REG_IRQ_STATUS, 32'h7F);

    // The next image follows the cut one
    push_image(images[after]);
    expect_descriptor(after, DESC_GOOD, "pushed after the cut");
    expect_window(after);
  endtask

  // --------------------------------------------------------------------------
  // Wrapper reset after a whole image, whose cut the library fetch drops
  // --------------------------------------------------------------------------
  task automatic wrapper_reset_after_image(int unsigned next);
    int unsigned position = 1;
    int unsigned refusals;
    int unsigned words = images[next].length / 8;

    wrapper_reset();
    wait_link_up("after a wrapper reset between images");

    // Stray words before the start of image are dropped as well, and updates
    // with CMD 0 or 3 push nothing
    push_tokens(images[next].image, position, 4, 1'b0, refusals);
    position = 0;
    push_tokens(images[next].image, position, 1 + words / 2, 1'b0, refusals);
    scan(1'b0, 66, {2'd0, 64'hFFFF_FFFF_FFFF_FFFF}, captured);
    scan(1'b0, 66, {2'd3, 64'h0123_4567_89AB_CDEF}, captured);
    push_tokens(images[next].image, position, 1 + words, 1'b0, refusals);
    expect_descriptor(next, DESC_GOOD, "pushed after the dropped cut");
    expect_window(next);
    tb.apb.expect_read(REG_IRQ_STATUS, 32'h0, 32'h4, "IMAGE_BAD after a dropped cut");
  endtask

  // --------------------------------------------------------------------------
  // Wrapper reset in mid-access
  // --------------------------------------------------------------------------
  // The reset comes on one of the first WRCK edges after the update that
  // starts a write. A write the reset caught before it crossed is lost, and
  // one that crossed is completed with its result dropped. By the fourth edge
  // the crossing has long been up, so that write must have been performed.
  task automatic wrapper_reset_in_access(int unsigned width);
    logic [31:0] earlier;
    logic [31:0] written;
    for (int unsigned edges = 0; edges < 4; edges++) begin
      written = 32'h0000_0120 + edges;
      tb.apb.read(REG_WINDOW_LEN, earlier);
      access_start(1'b1, REG_WINDOW_LEN, written, captured);
      repeat (edges) @(negedge tb.wrck);
      wrapper_reset(1'b1, width);
      wait_link_up("after a wrapper reset in mid-access");
      access_start(1'b0, REG_WINDOW_LEN, 32'h0, captured);
      tb_check(captured[51:0] == '0, $sformatf(
               "REG_ACCESS %h after the wrapper reset, expected all zero", captured[51:0]));
      access_wait(captured);
      tb.apb.read(REG_WINDOW_LEN, value);
      tb_check(captured[31:0] == value && (value == earlier || value == written), $sformatf(
               "WINDOW_LEN %h after a write of %h cut by the wrapper reset, %h before it",
               value,
               written,
               earlier
               ));
      tb_check(edges < 3 || value == written, $sformatf(
               "write of %h lost to a wrapper reset %0d edges after its update", written, edges + 1
               ));
      $display("write cut by a wrapper reset on edge %0d after its update: %0s", edges + 1,
               value == written ? "performed" : "lost");
    end
  endtask

  // An access waiting for the crossing is lost with the wrapper state. The
  // crossing is held down by a manager reset to keep it waiting.
  task automatic waiting_access_lost();
    @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b0;
    access_start(1'b1, REG_WINDOW_LEN, 32'h0000_0456, captured);
    scan(1'b0, 52, '0, captured, 1'b0);
    tb_check(captured[ACCESS_BUSY] && !captured[ACCESS_DONE], $sformatf(
             "REG_ACCESS %h during the manager reset, expected BUSY", captured[51:0]));
    access_start(1'b1, REG_WINDOW_LEN, 32'h0000_0789, captured);
    expect_status(ACC_REF | BUSY | MGR_RESET, ACC_REF | BUSY | MGR_RESET,
                  "with an access refused during the manager reset");
    wrapper_reset();
    repeat (20) @(negedge tb.wrck);
    @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b1;
    wait_link_up("after both resets");
    expect_status('0, PUSH_REF | ACC_REF | BUSY | DONE | ERROR, "after the wrapper reset");
    tb.apb.expect_read(REG_WINDOW_LEN, WINDOW_RESET, 32'hFFFF_FFFF, "after a lost write");
    access_start(1'b0, REG_WINDOW_LEN, 32'h0, captured);
    tb_check(captured[51:0] == '0, $sformatf(
             "REG_ACCESS %h after the lost access, expected all zero", captured[51:0]));
    access_wait(captured);
    tb_check(captured[31:0] == WINDOW_RESET, $sformatf(
             "WINDOW_LEN %h over the wrapper after a lost write", captured[31:0]));
    clear_sticky();
  endtask

  // --------------------------------------------------------------------------
  // Manager reset in mid-image
  // --------------------------------------------------------------------------
  task automatic manager_reset_in_image(int unsigned first);
    int unsigned position = 0;
    int unsigned refusals;
    logic [65:0] earlier;

    start_epoch();
    push_tokens(images[first].image, position, CUT_POSITION, 1'b0, refusals);
    set_instruction(WIR_REG_READ);
    scan(1'b0, 52, '0, earlier, 1'b0);
    @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b0;

    // Pushes are refused and a register access waits
    push_tokens(images[first].image, position, 1 + images[first].length / 8, 1'b1, refusals);
    img_word_status(captured);
    tb_check(captured[4:0] == (PUSH_REFUSED | PUSH_MGR_RESET), $sformatf(
             "IMG_WORD %h during the manager reset, expected REFUSED and MGR_RESET", captured[4:0]
             ));
    access_start(1'b0, REG_ID, 32'h0, captured);
    tb_check(captured[51:0] == earlier[51:0], $sformatf(
             "REG_ACCESS %h during the manager reset, %h before it", captured[51:0], earlier[51:0]
             ));
    access_start(1'b0, REG_EPOCH_COUNT, 32'h0, captured);
    tb_check(captured[ACCESS_BUSY] && !captured[ACCESS_DONE] && captured[47:32] == REG_ID,
             $sformatf("REG_ACCESS %h, expected the first access waiting", captured[51:0]));
    scan(1'b0, 52, '0, captured, 1'b0);
    tb_check(captured[ACCESS_REFUSED] && captured[ACCESS_BUSY] && captured[47:32] == REG_ID,
             $sformatf("REG_ACCESS %h after a start while busy, expected REFUSED", captured[51:0]));
    expect_status(STICKY | BUSY, ~(FULL | DRAINED), "during the manager reset");

    // First host read out of reset, then the waiting access
    manager_release_with_read(8);
    access_wait(captured);
    tb_check(captured[47:32] == REG_ID && captured[31:0] == ID_VALUE && !captured[ACCESS_ERROR],
             $sformatf("waiting access after the manager reset: %h", captured[51:0]));
    expect_status(STICKY | IDLE | DONE, ~(FULL | DRAINED), "after the manager reset");
    expect_manager_reset_values();
    clear_sticky();
    expect_status(IDLE | DONE, '1, "after clearing the sticky bits");
    img_word_status(captured);
    tb_check(captured[4:0] == PUSH_LINK_UP, $sformatf(
             "IMG_WORD %h after clearing the sticky bits", captured[4:0]));

    // A fresh epoch takes a whole image, with nothing left of the cut one
    start_epoch();
    push_image(images[first]);
    expect_descriptor(first, DESC_GOOD, "pushed after the manager reset");
    expect_window(first);
  endtask

  // --------------------------------------------------------------------------
  // Manager reset in mid-access, at every cycle of a range after the update
  // --------------------------------------------------------------------------
  task automatic manager_reset_in_access(int unsigned width);
    int unsigned        performed = 0;
    int unsigned        completed = 0;
    int unsigned        abandoned = 0;
    string              outcomes = "";
    logic        [31:0] written;

    set_instruction(WIR_REG_WRITE);
    for (int unsigned delay = 0; delay < SWEEP; delay++) begin
      written = 32'h0001_0000 + delay;
      fork
        access_start(1'b1, REG_WINDOW_LEN, written, captured);
        begin
          @(posedge tb.wrck iff (tb.wr_update && !tb.wr_select_wir));
          repeat (delay) @(posedge tb.clk);
          tb.mgr_rst_n <= 1'b0;
          repeat (width) @(posedge tb.clk);
          tb.mgr_rst_n <= 1'b1;
        end
      join
      access_wait(captured);
      tb.apb.read(REG_WINDOW_LEN, value);
      if (!captured[ACCESS_ERROR] && value == written) begin
        performed++;
        outcomes = {outcomes, "p"};
      end else if (!captured[ACCESS_ERROR] && value == WINDOW_RESET) begin
        completed++;
        outcomes = {outcomes, "c"};
      end else if (captured[ACCESS_ERROR] && value == WINDOW_RESET) begin
        abandoned++;
        outcomes = {outcomes, "a"};
      end else
        tb_error($sformatf(
                 "write of %h with a manager reset %0d cycles after it: ERROR %0d, WINDOW_LEN %h",
                 written,
                 delay,
                 captured[ACCESS_ERROR],
                 value
                 ));
      tb_check(captured[47:32] == REG_WINDOW_LEN && !captured[ACCESS_REFUSED], $sformatf(
               "REG_ACCESS %h after a manager reset in mid-access", captured[51:0]));
      expect_status(MGR_RESET, MGR_RESET, "after a manager reset in mid-access");
      clear_sticky();
    end
    $display("manager reset 0 to %0d cycles after a write: %s", SWEEP - 1, outcomes);
    $display("%0d performed after the reset (p), %0d completed before it (c), %0d abandoned (a)",
             performed, completed, abandoned);
    tb_check(abandoned > 0, "no write was abandoned with DONE and ERROR");
  endtask

  // --------------------------------------------------------------------------
  // Serial accesses in the first WRCK cycle after a manager reset
  // --------------------------------------------------------------------------
  // The register is shifted during the reset and updated on the first WRCK
  // edge after the release, in the same cycles as a host read.
  task automatic update_at_release();
    @(negedge tb.wrck);
    tb.wr_update = 1'b1;
    fork
      manager_release_with_read(1);
      begin
        @(negedge tb.wrck);
        tb.wr_update = 1'b0;
      end
    join
  endtask

  task automatic first_cycle_after_manager_reset();
    logic [65:0] token;

    // Register read, which waits for the crossing and is then performed
    @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b0;
    set_instruction(WIR_REG_READ);
    scan(1'b0, 52, {17'd0, 1'b1, REG_PARAMS, 32'h0}, captured, 1'b0);
    repeat (4) @(negedge tb.wrck);
    update_at_release();
    scan(1'b0, 52, '0, captured, 1'b0);
    tb_check((captured[ACCESS_BUSY] || captured[ACCESS_DONE]) && captured[47:32] == REG_PARAMS,
             $sformatf("REG_ACCESS %h, expected the first-cycle read accepted", captured[51:0]));
    access_wait(captured);
    tb_check(captured[31:0] == {15'd0, 1'b1, 8'd4, 8'(NUM_CLUSTERS)} && !captured[ACCESS_ERROR],
             $sformatf("first-cycle read of PARAMS over the wrapper: %h", captured[51:0]));
    clear_sticky();

    // Image push, refused while the crossing is still down
    @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b0;
    set_instruction(WIR_IMG_PUSH);
    token = {2'd2, 64'h0};
    scan(1'b0, 66, token, captured, 1'b0);
    repeat (4) @(negedge tb.wrck);
    update_at_release();
    img_word_status(captured);
    tb_check((captured[4:0] & ~PUSH_LINK_UP) == (PUSH_REFUSED | PUSH_MGR_RESET), $sformatf(
             "IMG_WORD %h after a first-cycle push, expected REFUSED and MGR_RESET", captured[4:0]
             ));
    wait_link_up("after a manager reset");
    expect_status(PUSH_REF | MGR_RESET, STICKY, "after a first-cycle push");
    clear_sticky();
    expect_manager_reset_values();
  endtask

  // --------------------------------------------------------------------------
  // Crossing up within 8 WRCK and 8 clock cycles of the end of a reset
  // --------------------------------------------------------------------------
  task automatic link_up_bound();
    logic [15:0] status;

    // Wrapper reset: STATUS captured on the ninth WRCK edge after the release
    wrapper_reset();
    set_instruction(WIR_STATUS, 1'b1);
    @(negedge tb.wrck);
    read_status(status);
    tb_check((status & (LINK_UP | MGR_UP)) == (LINK_UP | MGR_UP), $sformatf(
             "wrapper STATUS %h nine WRCK cycles after the wrapper reset", status));

    // Manager reset: STATUS captured after 8 clock and 8 WRCK cycles
    @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b0;
    repeat (16) @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b1;
    repeat (8) @(posedge tb.clk);
    repeat (8) @(posedge tb.wrck);
    read_status(status);
    tb_check((status & (LINK_UP | MGR_UP)) == (LINK_UP | MGR_UP), $sformatf(
             "wrapper STATUS %h eight WRCK and clock cycles after the manager reset", status));
    clear_sticky();
  endtask

  // --------------------------------------------------------------------------
  // Host and wrapper on one register
  // --------------------------------------------------------------------------
  // Each host access starts a given number of cycles after the update of the
  // serial one. Both complete, and the register holds one of the two values.
  task automatic host_and_wrapper(logic [15:0] addr, string what);
    int unsigned serial_last = 0;
    int unsigned host_last = 0;
    logic [31:0] serial_value;
    logic [31:0] host_value;
    logic [31:0] previous;
    logic [31:0] seen;

    tb.apb.read(addr, previous);
    set_instruction(WIR_REG_WRITE);
    for (int unsigned delay = 0; delay < SWEEP; delay++) begin
      serial_value = 32'h5A00_0000 | (delay << 4);
      host_value   = 32'hA500_0000 | (delay << 4);
      fork
        begin
          access_start(1'b1, addr, serial_value, captured);
          access_wait(captured);
          tb_check(!captured[ACCESS_ERROR] && !captured[ACCESS_REFUSED], $sformatf(
                   "serial write of %s against the host: %h", what, captured[51:0]));
        end
        begin
          @(posedge tb.wrck iff (tb.wr_update && !tb.wr_select_wir));
          repeat (delay) @(posedge tb.clk);
          if (delay % 2 == 0) begin
            tb.apb.write(addr, host_value);
          end else begin
            tb.apb.read(addr, seen);
            tb_check(seen == previous || seen == serial_value, $sformatf(
                     "host read of %s during a serial write of %h: %h, %h before it",
                     what,
                     serial_value,
                     seen,
                     previous
                     ));
          end
        end
      join
      tb.apb.read(addr, value);
      if (delay % 2 == 0) begin
        if (value == serial_value) serial_last++;
        else if (value == host_value) host_last++;
        else
          tb_error($sformatf(
                   "%s %h after writes of %h (serial) and %h (host)",
                   what,
                   value,
                   serial_value,
                   host_value
                   ));
      end else begin
        tb_check(value == serial_value, $sformatf(
                 "%s %h after a serial write of %h", what, value, serial_value));
      end
      previous = value;
    end
    $display("%s written by both: serial value kept %0d times, host value %0d times", what,
             serial_last, host_last);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    test_name = "t_wrapper_resets";
    base_seed = 64'd1600;
    fork
      begin
        while (cycle < 64'd3_000_000) @(posedge tb.clk);
        tb_error("watchdog: 3000000 cycles");
        tb_finish();
      end
    join_none

    // Three copies of the shortest snippet, never run because no claim is granted
    snippet_library = new();
    if (!snippet_library.load(lib_path)) begin
      tb_error("library did not load");
      tb_finish();
    end
    foreach (snippet_library.snippets[i])
    if (shortest == null || snippet_library.snippets[i].length < shortest.length)
      shortest = snippet_library.snippets[i];
    for (int unsigned d = 10; d < 13; d++) begin
      images[d] = shortest.clone(d);
      rotation.push_back(d);
    end

    power_on();
    start_epoch();

    // Wrapper reset alone
    $display("%0d: wrapper reset in an image", cycle);
    wrapper_reset_in_image(10, 11, 12);
    $display("%0d: wrapper reset after an image", cycle);
    wrapper_reset_after_image(10);
    $display("%0d: wrapper reset in an access", cycle);
    wrapper_reset_in_access(6);
    wrapper_reset_in_access(4);
    $display("%0d: waiting access lost", cycle);
    waiting_access_lost();

    // Manager reset alone
    $display("%0d: manager reset in an image", cycle);
    manager_reset_in_image(10);
    $display("%0d: manager reset in an access", cycle);
    manager_reset_in_access(16);
    manager_reset_in_access(1);
    $display("%0d: first cycle after a manager reset", cycle);
    first_cycle_after_manager_reset();
    $display("%0d: crossing up after each reset", cycle);
    link_up_bound();

    // Requests that meet
    $display("%0d: host and wrapper on one register", cycle);
    host_and_wrapper(REG_WINDOW_LEN, "WINDOW_LEN");
    host_and_wrapper(REG_DESC + 16'd8, "descriptor word 2");
    tb_finish();
  end

endmodule
