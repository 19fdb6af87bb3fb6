// ============================================================================
// t_smoke.sv : one epoch end to end with register checks
// ============================================================================

module t_smoke #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string              lib_path;
  int unsigned        order    [$];
  logic        [31:0] value;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_smoke", 64'd101, 64'd400_000 * NUM_CLUSTERS);
    tb.load_library(lib_path);
    tb.power_on();

    // Reset values and access rules
    tb.apb.expect_read(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
    tb.apb.expect_read(REG_PARAMS, {15'd0, 1'b0, 8'd4, 8'(NUM_CLUSTERS)}, 32'hFFFF_FFFF, "PARAMS");
    tb.apb.expect_read(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL");
    tb.apb.expect_read(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS");
    tb.apb.expect_read(REG_WINDOW_LEN, 32'd8000, 32'hFFFF_FFFF, "WINDOW_LEN");
    tb.apb.expect_read(REG_SCR_BASE_LO, 32'h0000_1000, 32'hFFFF_FFFF, "SCR_BASE_LO");
    tb.apb.expect_read(REG_RST_PULSE, 32'd16, 32'hFFFF_FFFF, "RST_PULSE");
    tb.apb.expect_read(REG_DRAIN_LIMIT, 32'd1024, 32'hFFFF_FFFF, "DRAIN_LIMIT");
    tb.apb.expect_read(REG_ROT_LEN, 32'd1, 32'hFFFF_FFFF, "ROT_LEN");
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'd0, 32'hFFFF_FFFF, "EPOCH_COUNT");
    tb.apb.expect_read(REG_LOG_STATUS, 32'd0, 32'hFFFF_FFFF, "LOG_STATUS");
    tb.apb.read(16'h0038, value, 1'b1);
    tb_check(value == 32'h0, $sformatf("unmapped read returned %h", value));
    tb.apb.write(16'h003C, 32'h1, 1'b1);
    tb.apb.write(REG_ID, 32'h1, 1'b1);
    tb.apb.write(REG_WINDOW_LEN, 32'd0, 1'b1);
    tb.apb.write(REG_WINDOW_LEN, 32'd777, 1'b1, 4'h3);
    tb.apb.expect_read(REG_WINDOW_LEN, 32'd8000, 32'hFFFF_FFFF, "WINDOW_LEN after refused writes");
    tb.apb.write(REG_RST_PULSE, 32'd0, 1'b1);
    tb.apb.write(REG_RST_PULSE, 32'd33, 1'b1);
    tb.apb.write(REG_ROT_LEN, 32'd0, 1'b1);
    tb.apb.write(REG_ROT_LEN, 32'd257, 1'b1);
    if (NUM_CLUSTERS < 16) tb.apb.write(REG_QUAR_SET, 32'(4 * NUM_CLUSTERS), 1'b1);
    tb.apb.write(REG_TEST_BASE_LO, 32'hFFFF_FFFF);
    tb.apb.expect_read(REG_TEST_BASE_LO, 32'hFFFF_F000, 32'hFFFF_FFFF, "TEST_BASE_LO low bits");

    // Library and one epoch
    tb.configure(3000);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    tb.open_epoch();
    tb.wait_epoch_closed(64'd300_000);
    tb.expect_all_passed(order);
    tb.check_results();
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'd1, 32'hFFFF_FFFF, "EPOCH_COUNT");
    tb.finish();
  end

endmodule
