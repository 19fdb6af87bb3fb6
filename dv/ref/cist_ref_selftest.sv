// ============================================================================
// cist_ref_selftest.sv : self-test of the reference model
// ============================================================================

module cist_ref_selftest;
  import cist_ref_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %s", what);
    end
  endfunction

  function automatic verdict_t make_verdict(core_t core, logic [7:0] snippet, logic [3:0] epoch,
                                            cause_e cause);
    verdict_t verdict;
    verdict.core      = core;
    verdict.snippet   = snippet;
    verdict.epoch     = epoch;
    verdict.cause     = cause;
    verdict.signature = 64'h0123_4567_89AB_CDEF;
    verdict.retired   = 100;
    verdict.cycles    = 900;
    return verdict;
  endfunction

  // ==========================================================================
  // CRC and fold
  // ==========================================================================

  task automatic test_crc_and_fold();
    string             check_text;
    byte unsigned      text       [$];
    byte unsigned      empty      [$];
    cist_ref_compactor compactor;

    check_text = "123456789";
    for (int i = 0; i < check_text.len(); i++) text.push_back(check_text.getc(i));
    check(crc32c(text) == 32'hE306_9283, "CRC-32C of 123456789");
    check(crc32c(empty) == 32'h0, "CRC-32C of no bytes");

    check(misr_step(64'h8000_0000_0000_0000, 64'h0) == 64'h1B, "fold feedback");
    check(misr_step(64'h1, 64'h0) == 64'h2, "fold shift");
    check(misr_step(64'hFFFF_FFFF_FFFF_FFFF, 64'h0) == 64'hFFFF_FFFF_FFFF_FFE5, "fold all ones");
    check(misr_step(64'h0, 64'h5A) == 64'h5A, "fold input");

    // Known answers from the second implementation
    compactor = new();
    compactor.fold_retire(64'h8000_0020, 5'd5, 1'b1, 64'h1234);
    compactor.fold_retire(64'h8000_0024, 5'd3, 1'b0, 64'hDEAD);
    compactor.fold_store(40'h80_0100_03, 64'hAB00_0000, 8'h08);
    compactor.fold_store(40'h80_0100_08, 64'h0123_4567_89AB_CDEF, 8'hFF);
    check(compactor.retire_state == 64'hA000_0005_0000_49F4, "retire register");
    check(compactor.store_state == 64'h0126_456F_25A3_CC51, "store register");
    check(compactor.signature() == 64'h85A3_CC54_0126_0C9B, "signature");

    compactor.fold_store(40'h80_0100_10, 64'hFFFF_FFFF_FFFF_FFFF, 8'h00);
    check(compactor.beats == 3 && compactor.retires == 2, "fold counts");
    compactor.clear();
    check(compactor.signature() == 64'h0, "clear");
  endtask

  // ==========================================================================
  // Built images against their traces
  // ==========================================================================

  function automatic bit read_meta(string path, ref logic [63:0] values[string]);
    int    file;
    string line;
    string key;
    string text;
    logic [63:0] value;

    file = $fopen(path, "r");
    if (file == 0) return 1'b0;
    forever begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%s %s", key, text) != 2) continue;
      if (text.len() < 3 || text.substr(0, 1) != "0x") continue;
      void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
      values[key] = value;
    end
    $fclose(file);
    return 1'b1;
  endfunction

  function automatic bit read_image(string path, ref logic [63:0] words[$]);
    int           file;
    string        line;
    logic  [63:0] word;

    words.delete();
    file = $fopen(path, "r");
    if (file == 0) return 1'b0;
    forever begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  task automatic check_snippet(int index, string name, string folder);
    logic         [63:0] meta       [string];
    logic         [63:0] words      [$];
    byte unsigned        image_bytes[$];
    trace_t              trace;
    string               reason;
    string               keys       [8];
    logic         [63:0] signature;
    logic         [63:0] header;

    keys = '{
        "length",
        "crc",
        "entry_off",
        "tmpl_off",
        "tmpl_len",
        "retire_count",
        "cycle_limit",
        "golden"
    };
    if (!read_meta({folder, "/", name, ".meta"}, meta)) begin
      check(1'b0, {name, ": meta file missing"});
      return;
    end
    foreach (keys[i]) check(meta.exists(keys[i]), {name, ": meta key ", keys[i]});
    if (!read_image({folder, "/", name, ".img.hex"}, words)) begin
      check(1'b0, {name, ": image file missing"});
      return;
    end
    reason = read_trace({folder, "/", name, ".trace"}, trace);
    check(reason == "", {name, ": ", reason});
    if (reason != "" || words.size() < 4) return;

    foreach (words[i])
      for (int lane = 0; lane < 8; lane++) image_bytes.push_back(words[i][lane*8+:8]);
    signature = trace_signature(trace);

    // Header fields
    header = words[0];
    check(header[7:0] == 8'(index), {name, ": snippet number"});
    check(header[31:16] == meta["entry_off"][15:0], {name, ": entry offset"});
    check(header[47:32] == meta["tmpl_off"][15:0], {name, ": template offset"});
    check(header[63:48] == meta["tmpl_len"][15:0], {name, ": template length"});
    check(header[15:8] == 8'h0, {name, ": reserved header bits"});
    check(words[1][19:0] == meta["retire_count"][19:0], {name, ": retire count field"});
    check(words[1][53:32] == meta["cycle_limit"][21:0], {name, ": cycle limit field"});
    check(words[1][31:20] == 12'h0 && words[1][63:54] == 10'h0, {name, ": reserved count bits"});
    check(words[2] == meta["golden"], {name, ": golden field"});
    check(words[3] == 64'h0, {name, ": reserved word"});

    // Image rules
    check(64'(image_bytes.size()) == meta["length"], {name, ": length"});
    check(meta["length"] % 16 == 0 && meta["length"] <= 4096, {name, ": length rule"});
    check(meta["entry_off"] == 64'h20, {name, ": entry offset value"});
    check(
        meta["tmpl_off"] % 32 == 0 && meta["tmpl_len"] % 8 == 0 && meta["tmpl_len"] <= 1024 &&
          meta["tmpl_off"] + meta["tmpl_len"] <= meta["length"],
        {name, ": template rule"});
    check(meta["retire_count"] == 64'(trace.size()), {name, ": retire count against trace"});
    check(meta["cycle_limit"] >= 1 && meta["cycle_limit"] < (1 << 22), {name, ": cycle limit"});
    check(trace[0].pc == 64'h80_0000_20, {name, ": trace starts at the entry"});

    // Goldens and CRC recomputed here
    check(signature == meta["golden"], $sformatf(
          "%s: trace signature %h, golden %h", name, signature, meta["golden"]));
    check(crc32c(image_bytes) == meta["crc"][31:0], {name, ": image CRC"});
    $display("snippet %0d %s retired %0d signature %h", index, name, trace.size(), signature);
  endtask

  task automatic test_images();
    string folder;
    string list_path;
    string line;
    string name;
    int    file;
    int    index;
    int    count;

    if (!$value$plusargs("images=%s", folder)) begin
      check(1'b0, "no +images= given");
      return;
    end
    list_path = {folder, "/library.lst"};
    file = $fopen(list_path, "r");
    if (file == 0) begin
      check(1'b0, {"cannot open ", list_path});
      return;
    end
    count = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%d %s", index, name) != 2) continue;
      check(index == count, {name, ": library index in order"});
      check_snippet(index, name, folder);
      count++;
    end
    $fclose(file);
    check(count >= 6, "library holds at least six snippets");
  endtask

  // ==========================================================================
  // Classification
  // ==========================================================================

  task automatic test_classes();
    cist_ref_model model;
    model = new(8);
    model.epoch_open();

    // Pass, first failure, permanent failure
    check(model.record_verdict(make_verdict(0, 8'd1, 4'd1, CAUSE_PASS)) == CLASS_PASS,
          "pass, no suspect");
    check(model.record_verdict(make_verdict(0, 8'd1, 4'd1, CAUSE_MISMATCH)) == CLASS_FIRST,
          "failure, no suspect");
    check(model.suspect_valid[0] && model.suspect_snippet[0] == 8'd1,
          "suspect set by a first failure");
    check(model.record_verdict(make_verdict(0, 8'd1, 4'd1, CAUSE_HANG)) == CLASS_PERMANENT,
          "failure, suspect");
    check(model.quarantine[0], "permanent failure quarantines");
    check(model.irq_status[IrqQuarantine], "quarantine interrupt");

    // Plain-argument form
    check(model.verdict(3, 2, 1, 2'd0, 64'h0) == CLASS_PASS, "plain pass");
    check(model.verdict(3, 2, 1, 2'd3, 64'h0, 50, 60) == CLASS_FIRST, "plain errant");
    check(model.quarantined(0) && !model.quarantined(3), "quarantine query");

    // Transient: the retry passes
    check(model.record_verdict(make_verdict(1, 8'd3, 4'd1, CAUSE_ERRANT)) == CLASS_FIRST,
          "errant is a failure");
    check(model.record_verdict(make_verdict(1, 8'd3, 4'd1, CAUSE_PASS)) == CLASS_TRANSIENT,
          "pass, suspect of this snippet");
    check(!model.suspect_valid[1], "transient clears the suspect");
    check(!model.quarantine[1], "transient does not quarantine");

    // A suspect of another snippet
    check(model.record_verdict(make_verdict(2, 8'd4, 4'd1, CAUSE_MISMATCH)) == CLASS_FIRST,
          "first on 4");
    check(model.record_verdict(make_verdict(2, 8'd5, 4'd1, CAUSE_PASS)) == CLASS_PASS,
          "pass, suspect of another snippet");
    check(model.suspect_valid[2] && model.suspect_snippet[2] == 8'd4,
          "suspect kept by another pass");
    check(model.record_verdict(make_verdict(2, 8'd6, 4'd1, CAUSE_HANG)) == CLASS_PERMANENT,
          "failure, suspect of another snippet");

    // Software quarantine and release
    model.suspect_clear(2);
    check(!model.suspect_valid[2] && model.quarantine[2], "suspect clear keeps quarantine");
    model.quarantine_clear(0);
    model.quarantine_set(5);
    check(model.eligible_mask() == 64'hDB, "eligible mask");
    check(model.reg_quar(1'b0) == 32'h24 && model.reg_quar(1'b1) == 32'h0, "QUAR registers");
    check(model.record_verdict(make_verdict(0, 8'd1, 4'd1, CAUSE_MISMATCH)) == CLASS_FIRST,
          "released core starts without suspect");
  endtask

  // ==========================================================================
  // Pass maps, exactly once
  // ==========================================================================

  task automatic test_pass_maps();
    cist_ref_model model;
    verdict_t      verdict;
    model = new(64);

    // No epoch open
    void'(model.record_verdict(make_verdict(7, 8'd9, 4'd0, CAUSE_PASS)));
    check(model.pass_row(8'd9, 1'b0) == 64'h0 && model.dropped_verdicts == 1,
          "verdict without epoch");

    model.epoch_open();
    check(model.epoch_tag == 4'd1 && model.reg_epoch_count() == 1, "epoch opened");

    // Duplicate verdicts record once
    void'(model.record_verdict(make_verdict(7, 8'd9, 4'd1, CAUSE_PASS)));
    void'(model.record_verdict(make_verdict(7, 8'd9, 4'd1, CAUSE_PASS)));
    check(model.pass_row(8'd9, 1'b0) == 64'h80, "bit set once");
    check(model.duplicate_passes == 1, "duplicate counted");
    void'(model.record_verdict(make_verdict(40, 8'd9, 4'd1, CAUSE_PASS)));
    check(model.reg_pass(8'd9, 1'b0, 1'b1) == 32'h100 && model.reg_pass(8'd9, 1'b0, 1'b0) == 32'h80,
          "two verdicts on one row");
    check(model.need_mask(8'd9) == ~64'h100_0000_0080, "need mask");

    // Transient records too, a stale epoch does not
    void'(model.record_verdict(make_verdict(8, 8'd9, 4'd1, CAUSE_MISMATCH)));
    void'(model.record_verdict(make_verdict(8, 8'd9, 4'd1, CAUSE_PASS)));
    void'(model.record_verdict(make_verdict(9, 8'd9, 4'd0, CAUSE_PASS)));
    check(model.pass_row(8'd9, 1'b0) == 64'h100_0000_0180, "transient recorded, stale dropped");
    check(model.dropped_verdicts == 2, "stale verdict counted");

    // Close swaps, open clears the new current map
    model.epoch_close(CLOSE_COMPLETE);
    check(model.irq_status[IrqEpochDone] && !model.irq_status[IrqEpochMissed], "done interrupt");
    check(model.pass_row(8'd9, 1'b1) == 64'h100_0000_0180, "previous map after close");
    void'(model.record_verdict(make_verdict(7, 8'd9, 4'd1, CAUSE_PASS)));
    check(model.pass_row(8'd9, 1'b1) == 64'h100_0000_0180 && model.dropped_verdicts == 3,
          "verdict after close dropped");
    model.epoch_open();
    check(model.pass_row(8'd9, 1'b0) == 64'h0, "open clears current");
    void'(model.record_verdict(make_verdict(7, 8'd9, 4'd2, CAUSE_PASS)));
    check(model.pass_row(8'd9, 1'b0) == 64'h80, "same core and snippet in a new epoch");
    model.epoch_close(CLOSE_DEADLINE);
    check(model.irq_status[IrqEpochMissed], "missed interrupt");
    check(model.pass_row(8'd9, 1'b1) == 64'h80, "second swap");

    // A tag given by the testbench
    model.epoch_open(9);
    check(model.epoch_tag == 4'd9 && model.epoch_count == 3, "given epoch tag");
    model.epoch_close();
    model.epoch_open(2);
    model.epoch_close();

    // Epoch tag wraps at four bits
    repeat (14) begin
      model.epoch_open();
      model.epoch_close(CLOSE_SOFTWARE);
    end
    check(model.epoch_tag == 4'd0 && model.epoch_count == 18, "epoch tag wraps");

    // A predicted pass must carry the golden
    model.set_golden(8'd9, 64'h0123_4567_89AB_CDEF);
    verdict = make_verdict(3, 8'd9, 4'd0, CAUSE_PASS);
    check(model.signature_consistent(verdict), "golden pass");
    verdict.signature[17] = ~verdict.signature[17];
    check(!model.signature_consistent(verdict), "pass with a wrong signature");
    verdict.cause = CAUSE_MISMATCH;
    check(model.signature_consistent(verdict), "mismatch with a wrong signature");
  endtask

  // ==========================================================================
  // Retry queue, syndrome log and manager reset
  // ==========================================================================

  task automatic test_retry_and_log();
    cist_ref_model        model;
    log_entry_t           entry;
    verdict_t             verdict;
    logic          [63:0] word;
    bit                   found;
    model = new(64);
    model.epoch_open();

    // Retry queued once a snippet
    void'(model.record_verdict(make_verdict(10, 8'd12, 4'd1, CAUSE_MISMATCH)));
    void'(model.record_verdict(make_verdict(11, 8'd12, 4'd1, CAUSE_HANG)));
    void'(model.record_verdict(make_verdict(12, 8'd13, 4'd1, CAUSE_ERRANT)));
    check(model.retry_count() == 2 && model.retry_head() == 8'd12, "retry queued once");
    check(model.retry_pop() == 8'd12 && model.retry_head() == 8'd13, "retry order");
    void'(model.record_verdict(make_verdict(20, 8'd12, 4'd1, CAUSE_MISMATCH)));
    check(model.retry_count() == 2, "requeued after the pop");
    model.retry_drop();
    check(model.irq_status[IrqRetryDrop] && model.retry_head() == 8'd12, "retry drop");

    // Head entry fields
    check(model.log_count() == 4 && model.irq_status[IrqLog], "log entries");
    found = model.log_head(entry);
    check(found && entry.core == 6'd10 && entry.cause == CAUSE_MISMATCH && entry.cls == CLASS_FIRST,
          "log head");
    check(model.reg_log_meta() == {10'h0, 2'd1, 2'd1, 4'd1, 8'd12, 6'd10}, "LOG_META");
    check(model.reg_log_counts() == 32'd100 && model.reg_log_cycles() == 32'd900, "LOG counts");
    check(model.reg_log_sig_lo() == 32'h89AB_CDEF && model.reg_log_sig_hi() == 32'h0123_4567,
          "LOG signature");
    model.log_pop();
    word = {32'h0, model.reg_log_meta()};
    check(model.log_count() == 3 && word[5:0] == 6'd11, "log pop");

    // Saturated counts
    verdict         = make_verdict(30, 8'd40, 4'd1, CAUSE_HANG);
    verdict.retired = 32'h0030_0000;
    verdict.cycles  = 32'h0100_0000;
    void'(model.record_verdict(verdict));
    check(model.log[3].retired == 20'hF_FFFF && model.log[3].cycles == 22'h3F_FFFF,
          "saturated counts");
    word = verdict_meta_word(verdict, CLASS_FIRST);
    check(word == {22'h3F_FFFF, 20'hF_FFFF, 2'd1, 2'd2, 4'd1, 8'd40, 6'd30}, "metadata flit");

    // Full log loses and counts
    for (int core = 32; core < 48; core++) begin
      void'(model.record_verdict(make_verdict(6'(core), 8'(core), 4'd1, CAUSE_MISMATCH)));
    end
    check(model.log_count() == LogDepth, "log full");
    check(model.reg_log_status() == {16'd4, 8'h0, 8'd16}, "LOG_STATUS");
    check(model.irq_status[IrqLogOverflow], "overflow interrupt");
    model.irq_clear(32'h30);
    check(
        !model.irq_status[IrqLog] && !model.irq_status[IrqLogOverflow] &&
          model.irq_status[IrqRetryDrop],
        "interrupt clear");

    // Manager reset keeps quarantine and suspect state
    void'(model.record_verdict(make_verdict(10, 8'd7, 4'd1, CAUSE_MISMATCH)));
    check(model.quarantine[10], "second failure quarantines");
    model.manager_reset();
    check(model.quarantine[10] && model.suspect_valid[11], "core state survives a manager reset");
    check(
        model.log_count() == 0 && model.reg_log_status() == 32'h0 && model.retry_count() == 0 &&
          model.epoch_count == 0 && model.irq_status == 32'h0 && !model.epoch_active,
        "manager state cleared");
    model.system_reset();
    check(!model.quarantine[10] && !model.suspect_valid[11], "system reset clears core state");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    test_crc_and_fold();
    test_classes();
    test_pass_maps();
    test_retry_and_log();
    test_images();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $display("FAIL cist_ref_selftest");
      $fatal(1, "reference model self-test failed");
    end
    $display("PASS cist_ref_selftest");
    $finish;
  end

endmodule
