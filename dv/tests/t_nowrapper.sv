// ============================================================================
// t_nowrapper.sv : build without the test-access wrapper
// ============================================================================

module t_nowrapper #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam real WRCK_HALF = 18.5;
  localparam logic [31:0] CTRL_IMG_SRC = 32'h10;

  // The design is built without the wrapper, and the serial pins are still
  // driven to show that nothing behind them answers.
  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  bit serial_running = 1'b1;

  always #(WRCK_HALF) tb.wrck = ~tb.wrck;

  always @(negedge tb.wrck) if (tb.wso) tb_error("WSO high without the wrapper");

  // --------------------------------------------------------------------------
  // Serial traffic
  // --------------------------------------------------------------------------
  task automatic scan(bit wir, int unsigned length, logic [65:0] data_in);
    @(negedge tb.wrck);
    tb.wr_select_wir = wir;
    tb.wr_capture    = 1'b1;
    @(negedge tb.wrck);
    tb.wr_capture = 1'b0;
    tb.wr_shift   = 1'b1;
    for (int unsigned i = 0; i < length; i++) begin
      tb.wsi = data_in[i];
      @(negedge tb.wrck);
    end
    tb.wr_shift  = 1'b0;
    tb.wr_update = 1'b1;
    @(negedge tb.wrck);
    tb.wr_update     = 1'b0;
    tb.wr_select_wir = 1'b0;
  endtask

  // Register writes and image pushes as a tester would send them
  task automatic serial_traffic();
    tb.wrst_n = 1'b0;
    repeat (6) @(negedge tb.wrck);
    tb.wrst_n = 1'b1;
    while (serial_running) begin
      scan(1'b1, 4, 66'h1);
      scan(1'b0, 52, {17'd0, 1'b1, REG_WINDOW_LEN, 32'd777});
      scan(1'b1, 4, 66'h1);
      scan(1'b0, 52, {17'd0, 1'b1, REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC | CTRL_EPOCH_CLOSE});
      scan(1'b1, 4, 66'h3);
      scan(1'b0, 66, {2'd2, 64'h0});
      scan(1'b0, 66, {2'd1, 64'hDEAD_BEEF_0123_4567});
      scan(1'b1, 4, 66'h4);
      scan(1'b0, 16, 66'h203);
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  string              lib_path;
  int unsigned        order    [$];
  logic        [31:0] status;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_nowrapper", 64'd1700, 64'd400_000 * NUM_CLUSTERS);
    tb.load_library(lib_path);
    tb.power_on();
    fork
      serial_traffic();
    join_none

    // Parameters and the image source
    tb.apb.expect_read(REG_PARAMS, {15'd0, 1'b0, 8'd4, 8'(NUM_CLUSTERS)}, 32'hFFFF_FFFF, "PARAMS");
    tb.apb.write(REG_CTRL, CTRL_IMG_SRC);
    tb.apb.expect_read(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after setting IMG_SRC");
    tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC);
    tb.apb.expect_read(REG_CTRL, CTRL_TEST_EN, 32'hFFFF_FFFF, "CTRL after TEST_EN and IMG_SRC");
    tb.apb.write(REG_CTRL, 32'h0);

    // One epoch on images from DRAM, IMG_SRC written with the open
    tb.configure(3000);
    foreach (snippet_library.snippets[i]) begin
      if (order.size() == 4) break;
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_IMG_SRC | CTRL_EPOCH_OPEN);
    sb.open_epoch();
    tb.apb.read(REG_STATUS, status);
    tb_check(status[0] && status[7:4] == 4'(sb.epoch_tag), $sformatf(
             "STATUS %h after the open, expected epoch %0d open", status, sb.epoch_tag));
    tb.apb.expect_read(REG_CTRL, CTRL_TEST_EN, 32'hFFFF_FFFF, "CTRL after the open");
    tb.wait_epoch_closed(64'd300_000);
    tb.expect_all_passed(order);
    tb.check_results();
    tb_check(tb.dram.total_ars > 0, "no image was read from DRAM");

    // Nothing sent over the serial port took effect
    tb.apb.expect_read(REG_WINDOW_LEN, 32'd3000, 32'hFFFF_FFFF, "WINDOW_LEN");
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'd1, 32'hFFFF_FFFF, "EPOCH_COUNT");
    serial_running = 1'b0;
    tb.finish();
  end

endmodule
