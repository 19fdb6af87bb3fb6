// ============================================================================
// t_img_errors.sv : CRC error, read error and illegal descriptors
// ============================================================================

module t_img_errors #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned CRC_BAD = 200;
  localparam int unsigned AXI_BAD = 201;
  localparam int unsigned ALIGN_BAD = 202;
  localparam int unsigned LEN_BAD = 203;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                 lib_path;
  int unsigned           good     [$];
  int unsigned           order    [$];
  cist_tb_snippet        first;
  cist_tb_snippet        second;
  logic           [31:0] value;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_img_errors", 64'd404, 64'd2_000_000);
    tb.load_library(lib_path);
    first  = snippet_library.find(snippet_library.nth(0));
    second = snippet_library.find(snippet_library.nth(1));
    snippet_library.add(second.clone(CRC_BAD));
    snippet_library.add(first.clone(AXI_BAD, 4096));
    snippet_library.add(first.clone(ALIGN_BAD));
    snippet_library.add(second.clone(LEN_BAD));
    tb.power_on();
    tb.dram.latency_min = 50;
    tb.dram.latency_max = 120;
    tb.configure(4000);

    // Good images around the bad ones in the rotation
    tb.install(first.index, first.index);
    tb.install(CRC_BAD, CRC_BAD);
    tb.dram.corrupt(CRC_BAD, 40);
    tb.desc_expected[CRC_BAD] = DESC_CRC_ERR;
    tb.install(AXI_BAD, AXI_BAD);
    tb.dram.inject_error(AXI_BAD, 21);
    tb.desc_expected[AXI_BAD] = DESC_AXI_ERR;
    tb.install(ALIGN_BAD, ALIGN_BAD, 1'b1, 1'b1);
    tb.write_descriptor(LEN_BAD, image_addr(LEN_BAD), 24, second.crc, 1'b1);
    tb.desc_used[LEN_BAD]     = 1'b1;
    tb.desc_expected[LEN_BAD] = DESC_BAD_DESC;
    tb.install(second.index, second.index);
    order = '{first.index, CRC_BAD, AXI_BAD, ALIGN_BAD, LEN_BAD, second.index};
    good  = '{first.index, second.index};
    tb.program_rotation(order);

    tb.open_epoch();
    tb.wait_epoch_closed(64'd1_500_000);
    tb.expect_all_passed(good);
    tb_check(region_of(AXI_BAD).beats_sent > 21 && region_of(AXI_BAD).bursts < 16, $sformatf(
             "read error image: %0d beats in %0d bursts",
             region_of(
                 AXI_BAD
             ).beats_sent,
             region_of(
                 AXI_BAD
             ).bursts
             ));
    tb_check(region_of(CRC_BAD).fetches == 1, $sformatf(
             "CRC error image fetched %0d times", region_of(CRC_BAD).fetches));

    // Bad images leave no trace on any core
    tb.check_results();
    tb.apb.read(REG_QUAR_LO, value);
    tb_check(value == 32'h0, $sformatf("quarantine %h after bad images", value));
    tb.finish();
  end

endmodule
