// ============================================================================
// t_image_mid_epoch.sv : bad images in mid-epoch are never blamed on a core
// ============================================================================

module t_image_mid_epoch #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned GOOD = 0;
  localparam int unsigned CRC_BAD = 2;
  localparam int unsigned AXI_BAD = 3;
  localparam int unsigned BUSY_CORE = 3;
  localparam int unsigned ERROR_BEAT = 7;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  `include "cist_fault_checks.svh"

  string                  lib_path;
  int unsigned            order        [$] = '{GOOD, CRC_BAD, AXI_BAD};
  int unsigned            good_only    [$] = '{GOOD};
  longint unsigned        corrupted_at;
  longint unsigned        refetched_at;
  logic            [63:0] row_before;
  logic            [63:0] row_after;
  logic            [31:0] low;
  logic            [31:0] high;

  task automatic read_row(int unsigned snippet, bit previous, output logic [63:0] row);
    tb.apb.write(REG_PASS_SEL, {23'd0, previous, 8'(snippet)});
    tb.apb.read(REG_PASS_LO, low);
    tb.apb.read(REG_PASS_HI, high);
    row = {high, low};
  endtask

  function automatic int unsigned picks_of(int unsigned snippet);
    int unsigned count = 0;
    foreach (pick_notes[i]) if (pick_notes[i].snippet == snippet) count++;
    return count;
  endfunction

  function automatic longint unsigned pick_time(int unsigned snippet, int unsigned nth);
    int unsigned count = 0;
    foreach (pick_notes[i]) begin
      if (pick_notes[i].snippet != snippet) continue;
      if (count == nth) return pick_notes[i].at;
      count++;
    end
    return 0;
  endfunction

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_image_mid_epoch", 64'd1606, 64'd2_000_000);
    tb.load_library(lib_path);
    load_traces(lib_path);
    tb.power_on();
    tb.configure(4000);
    foreach (order[i]) install_snippet(order[i]);
    tb.program_rotation(order);

    // One core stays on a job, so the epoch reads every image again
    tb.disp.queue[BUSY_CORE].push_back(cycle);
    while (!tb.job_active[BUSY_CORE]) tb.settle(1);
    tb.disp.job_left[BUSY_CORE] = 32'h7FFF_FFFF;
    open_epoch_now();

    // Read error armed once the good image has been read, before the bad one is
    while (region_of(GOOD).good_fetches == 0) tb.settle(1);
    tb.dram.inject_error(AXI_BAD, ERROR_BEAT);
    next_status[AXI_BAD] = DESC_AXI_ERR;

    // CRC error on the second read, after some cores have passed the first
    while (region_of(CRC_BAD).good_fetches == 0) tb.settle(1);
    corrupted_at = cycle;
    tb.dram.corrupt(CRC_BAD, 40);
    next_status[CRC_BAD] = DESC_CRC_ERR;
    while (picks_of(CRC_BAD) < 2 && cycle < 1_500_000) tb.settle(1);
    refetched_at = cycle;
    read_row(CRC_BAD, 1'b0, row_before);
    $display("snippet %0d corrupted at %0d, read again at %0d, passed by %h", CRC_BAD,
             corrupted_at, refetched_at, row_before);
    while (fetch_pending.size() != 0) tb.settle(1);
    tb.settle(600);
    read_row(CRC_BAD, 1'b0, row_after);
    tb_check(row_after == row_before && row_before == sb.model.pass_row(CRC_BAD, 1'b0), $sformatf(
             "pass row of snippet %0d %h before the bad read, %h after, model %h",
             CRC_BAD,
             row_before,
             row_after,
             sb.model.pass_row(
                 CRC_BAD, 1'b0
             )
             ));
    tb_check(row_before != 0 && !row_before[BUSY_CORE], $sformatf(
             "pass row of snippet %0d %h: the first read did not reach the idle cores only",
             CRC_BAD,
             row_before
             ));
    tb.disp.job_left[BUSY_CORE] = 1;
    tb.wait_epoch_closed(64'd1_000_000);

    // Nothing ran from the bad images and no core carries any blame
    foreach (run_notes[i]) begin
      tb_check(run_notes[i].snippet != AXI_BAD, $sformatf(
               "core %0d ran the image with the read error", run_notes[i].core));
      tb_check(!(run_notes[i].snippet == CRC_BAD && run_notes[i].boot_at > refetched_at), $sformatf(
               "core %0d ran the image with the CRC error", run_notes[i].core));
      tb_check(run_notes[i].cause == cist_ref_pkg::CAUSE_PASS, $sformatf(
               "core %0d: verdict cause %0d", run_notes[i].core, run_notes[i].cause));
    end
    tb_check(picks_of(AXI_BAD) == 1 && picks_of(CRC_BAD) == 2, $sformatf(
             "read %0d times with the read error and %0d times with the CRC error",
             picks_of(
                 AXI_BAD
             ),
             picks_of(
                 CRC_BAD
             )
             ));
    tb_check(pick_time(AXI_BAD, 0) > pick_time(GOOD, 0), "read error image read first");
    tb_check(region_of(AXI_BAD).beats_sent > ERROR_BEAT, "read error never sent");
    tb.expect_all_passed(good_only);
    tb.check_descriptors();
    check_reruns();
    check_log_drained(0);
    tb.check_bitmaps(1'b1);
    tb.check_quarantine();
    check_interrupts("bad images");
    tb.apb.expect_read(REG_QUAR_LO, 32'h0, 32'hFFFF_FFFF, "QUAR_LO");
    tb.finish();
  end

endmodule
