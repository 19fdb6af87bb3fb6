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
  // Fault outcomes
  // ==========================================================================

  function automatic trace_entry_t make_entry(
      logic [63:0] pc, logic [4:0] rd, logic wen, logic [63:0] wdata, byte kind = "-",
      logic [39:0] addr = '0, logic [63:0] data = '0, int unsigned size = 0);
    trace_entry_t entry;
    entry.pc    = pc;
    entry.insn  = 32'h0000_0013;
    entry.rd    = rd;
    entry.wen   = wen;
    entry.wdata = wdata;
    entry.kind  = kind;
    entry.addr  = addr;
    entry.data  = data;
    entry.size  = size;
    return entry;
  endfunction

  // Fold of a trace cut after 'retires' instructions, with the stores of the
  // first 'stores' entries
  function automatic logic [63:0] partial_signature(trace_t trace, int unsigned retires,
                                                    int unsigned stores);
    cist_ref_compactor        compactor;
    logic              [39:0] addr;
    logic              [63:0] data;
    logic              [ 7:0] strb;
    compactor = new();
    foreach (trace[i]) begin
      if (i < stores && trace[i].kind == "S") begin
        store_beat(trace[i], addr, data, strb);
        compactor.fold_store(addr, data, strb);
      end
      if (i < retires)
        compactor.fold_retire(trace[i].pc, trace[i].rd, trace[i].wen, trace[i].wdata);
    end
    return compactor.signature();
  endfunction

  task automatic test_fault_outcomes();
    trace_t              trace;
    trace_t              changed;
    core_fault_t         fault;
    run_outcome_t        outcome;
    logic         [63:0] golden;

    trace.push_back(make_entry(64'h8000_0020, 5'd5, 1'b1, 64'h10));
    trace.push_back(make_entry(64'h8000_0024, 5'd0, 1'b0, 64'h0, "S", 40'h80_0100_00, 64'hAB, 1));
    trace.push_back(make_entry(64'h8000_0028, 5'd0, 1'b0, 64'h0));
    trace.push_back(make_entry(64'h8000_0040, 5'd6, 1'b1, 64'h20));
    trace.push_back(make_entry(64'h8000_0044, 5'd0, 1'b0, 64'h0, "S", 40'h80_0100_0A, 64'h1234, 2));
    trace.push_back(make_entry(64'h8000_0048, 5'd7, 1'b1, 64'hFF));
    golden  = trace_signature(trace);

    // Clean run
    outcome = predict_run(trace, no_fault(), golden, 900);
    check(
        outcome.cause == CAUSE_PASS && outcome.signature == golden && outcome.retired == 6 &&
          outcome.cycles == 0,
        "clean run passes");

    // Stuck bit, on write-backs only
    fault           = no_fault();
    fault.kind      = CORE_STUCK_BIT;
    fault.bit_index = 4;
    fault.bit_value = 1'b1;
    changed         = trace;
    foreach (changed[i]) if (changed[i].wen) changed[i].wdata[4] = 1'b1;
    outcome = predict_run(trace, fault, golden, 900);
    check(outcome.cause == CAUSE_MISMATCH && outcome.signature == trace_signature(changed
          ) && outcome.retired == 6, "stuck bit");
    fault.bit_value = 1'b0;
    fault.bit_index = 40;
    outcome = predict_run(trace, fault, golden, 900);
    check(outcome.cause == CAUSE_PASS, "stuck bit that matches every write-back escapes");

    // Wrong target from the first taken branch at or after retire 1
    fault       = no_fault();
    fault.kind  = CORE_WRONG_TARGET;
    fault.after = 1;
    changed     = trace;
    for (int i = 3; i < 6; i++) changed[i].pc = changed[i].pc + 64'h8;
    outcome = predict_run(trace, fault, golden, 900);
    check(outcome.cause == CAUSE_MISMATCH && outcome.signature == trace_signature(changed),
          "wrong branch target");
    fault.after = 3;
    outcome     = predict_run(trace, fault, golden, 900);
    check(outcome.cause == CAUSE_PASS, "no taken branch after the fault point");

    // Hang: retires stop, the store of the stalled instruction is folded
    fault       = no_fault();
    fault.kind  = CORE_HANG;
    fault.after = 4;
    outcome     = predict_run(trace, fault, golden, 900);
    check(
        outcome.cause == CAUSE_HANG && outcome.retired == 4 && outcome.cycles == 900 &&
          outcome.signature == partial_signature(
        trace, 4, 5), "hang");
    fault.after = 6;
    outcome     = predict_run(trace, fault, golden, 900);
    check(outcome.cause == CAUSE_PASS && outcome.retired == 6, "hang past the last retire");

    // Errant store ends the run before it is folded
    fault             = no_fault();
    fault.kind        = CORE_ERRANT_STORE;
    fault.store_index = 1;
    outcome           = predict_run(trace, fault, golden, 900);
    check(
        outcome.cause == CAUSE_ERRANT && outcome.retired == 4 &&
          outcome.signature == partial_signature(
        trace, 4, 4), "errant second store");
    fault.store_index = 0;
    outcome           = predict_run(trace, fault, golden, 900);
    check(
        outcome.cause == CAUSE_ERRANT && outcome.retired == 1 &&
          outcome.signature == partial_signature(
        trace, 1, 1), "errant first store");
    fault.store_index = 2;
    outcome           = predict_run(trace, fault, golden, 900);
    check(outcome.cause == CAUSE_PASS, "errant store past the last store");
  endtask

  // ==========================================================================
  // Retry queue depth
  // ==========================================================================

  task automatic test_retry_depth();
    cist_ref_model model;
    model = new(64);
    model.epoch_open();

    // Seventeen first failures on seventeen snippets
    for (int core = 0; core < 17; core++) begin
      void'(model.record_verdict(make_verdict(6'(core), 8'(100 + core), 4'd1, CAUSE_MISMATCH)));
    end
    check(model.retry_count() == RetryDepth, "retry queue holds 16");
    check(!model.retry_queued(8'd116), "full queue takes no new entry");
    check(model.log_count() == 16 && model.log_lost == 1, "every first failure is logged");

    // Deduplicated while queued, queued again after the pop
    void'(model.record_verdict(make_verdict(6'd20, 8'd100, 4'd1, CAUSE_HANG)));
    check(model.retry_count() == RetryDepth, "queued snippet not queued twice");
    check(model.retry_pop() == 8'd100, "oldest retry first");
    void'(model.record_verdict(make_verdict(6'd21, 8'd116, 4'd1, CAUSE_HANG)));
    check(model.retry_count() == RetryDepth && model.retry_queue[15].snippet == 8'd116,
          "free entry taken");
    void'(model.record_verdict(make_verdict(6'd22, 8'd100, 4'd1, CAUSE_HANG)));
    check(!model.retry_queued(8'd100), "full again");
  endtask

  // ==========================================================================
  // First failures refused by a full retry queue
  // ==========================================================================

  task automatic test_retry_full();
    cist_ref_model        model;
    log_entry_t           entry;
    class_e               verdict_class;
    bit                   found;
    logic          [63:0] row;
    logic          [63:0] need;
    model = new(64);
    model.epoch_open();

    // Sixteen first failures fill the queue, their entries read at once
    for (int core = 0; core < RetryDepth; core++) begin
      void'(model.record_verdict(make_verdict(6'(core), 8'(100 + core), 4'd1, CAUSE_MISMATCH)));
      model.log_pop();
    end
    check(model.retry_count() == RetryDepth && model.retry_refused == 0, "queue filled");
    model.irq_clear('1);

    // Two more on other snippets are refused
    verdict_class = model.record_verdict(make_verdict(6'd16, 8'd116, 4'd1, CAUSE_HANG));
    void'(model.record_verdict(make_verdict(6'd17, 8'd117, 4'd1, CAUSE_ERRANT)));
    check(verdict_class == CLASS_FIRST, "refused failure is FIRST");
    check(model.retry_count() == RetryDepth && model.retry_refused == 2 &&
              !model.retry_queued(8'd116) && !model.retry_queued(8'd117), "full queue refuses");
    check(model.suspect_valid[16] && model.suspect_snippet[16] == 8'd116 &&
              !model.quarantined(6'd16), "refused core is suspect");
    row  = model.pass_row(8'd116, 1'b0);
    need = model.need_mask(8'd116);
    check(!row[16] && need[16], "refused core still needs the snippet");
    found = model.log_head(entry);
    check(found && model.log_count() == 2 && entry.core == 6'd16 && entry.snippet == 8'd116 &&
              entry.cause == CAUSE_HANG && entry.cls == CLASS_FIRST, "refused failure logged");
    check(model.irq_status == (32'h1 << IrqLog), "only LOG set");

    // The queue drains oldest first and the refused snippets stay out
    for (int i = 0; i < RetryDepth; i++) begin
      check(model.retry_pop() == 8'(100 + i), $sformatf("retry %0d in order", i));
    end
    check(model.retry_count() == 0 && !model.irq_status[IrqRetryDrop], "nothing queued later");

    // Later runs of the refused snippets on their cores
    verdict_class = model.record_verdict(make_verdict(6'd16, 8'd116, 4'd1, CAUSE_PASS));
    row           = model.pass_row(8'd116, 1'b0);
    check(verdict_class == CLASS_TRANSIENT && !model.suspect_valid[16] && row[16],
          "later pass is TRANSIENT");
    verdict_class = model.record_verdict(make_verdict(6'd17, 8'd117, 4'd1, CAUSE_MISMATCH));
    check(verdict_class == CLASS_PERMANENT && model.quarantined(6'd17) &&
              model.irq_status[IrqQuarantine] && model.retry_count() == 0,
          "later failure is PERMANENT");
    check(model.log_count() == 4 && model.log[3].cls == CLASS_PERMANENT && model.retry_drops == 0,
          "later verdicts logged");
  endtask

  // ==========================================================================
  // Image picks against the retry queue
  // ==========================================================================

  task automatic test_picks();
    cist_ref_model model;
    string         problem;
    model               = new(4);
    model.settle_cycles = 100;
    model.now           = 1000;
    model.epoch_open();
    for (int d = 1; d <= 4; d++) model.descriptor_write(8'(d), 1'b1);

    // Rotation picks with nothing queued
    model.now = 1200;
    check(model.image_pick(8'd1) == "" && model.retry_picks == 0, "rotation pick");
    model.image_result(8'd1, STATUS_GOOD);
    check(!model.irq_status[IrqImageBad], "good image");

    // A retry queued after the previous pick may be taken now or later
    model.now = 1300;
    void'(model.record_verdict(make_verdict(0, 8'd1, 4'd1, CAUSE_MISMATCH)));
    model.now = 1500;
    check(model.image_pick(8'd2) == "" && model.raced_picks == 1, "retry racing the pick");
    model.now = 2000;
    problem   = model.image_pick(8'd3);
    check(problem != "", "settled retry passed over");
    model.now = 2100;
    check(model.image_pick(8'd1) == "" && model.retry_picks == 1 && model.retry_count() == 0,
          "retry taken");

    // A retry whose image comes back bad is dropped
    model.now = 2600;
    model.image_result(8'd1, STATUS_CRC_ERR);
    check(model.irq_status[IrqImageBad] && model.irq_status[IrqRetryDrop] && model.retry_drops == 1,
          "bad retry image dropped");
    model.irq_clear('1);

    // A disabled snippet is dropped without a read
    void'(model.record_verdict(make_verdict(1, 8'd2, 4'd1, CAUSE_HANG)));
    model.now = 2800;
    model.descriptor_write(8'd2, 1'b0);
    model.now = 3000;
    check(model.image_pick(8'd3) == "" && model.retry_count() == 1, "retry still racing");
    model.now = 3500;
    check(model.image_pick(8'd4
          ) == "" && model.retry_count() == 0 && model.retry_drops == 2 &&
              model.irq_status[IrqRetryDrop],
          "disabled retry dropped");
    model.now = 3600;
    check(model.image_pick(8'd2) != "", "disabled snippet picked");
    check(model.image_pick(8'd1) != "", "bad image picked");

    // A retry needed by no core is dropped
    model.irq_clear('1);
    model.now = 3700;
    void'(model.record_verdict(make_verdict(2, 8'd3, 4'd1, CAUSE_ERRANT)));
    void'(model.record_verdict(make_verdict(2, 8'd4, 4'd1, CAUSE_ERRANT)));
    for (int core = 0; core < 4; core++) begin
      if (core != 2) void'(model.record_verdict(make_verdict(6'(core), 8'd3, 4'd1, CAUSE_PASS)));
    end
    check(model.need_mask(8'd3) == 64'h0 && model.quarantined(2), "need mask empty");
    model.now = 4000;
    check(model.image_pick(8'd4) == "", "pick after the emptied need mask");
    model.now = 4500;
    check(model.image_pick(8'd4) == "" && model.retry_count() == 0 && model.retry_drops == 3,
          "unneeded retry dropped");

    // A complete close drops what is left
    model.irq_clear('1);
    model.quarantine_clear(2);
    void'(model.record_verdict(make_verdict(2, 8'd4, 4'd1, CAUSE_HANG)));
    check(model.retry_count() == 1, "queued before the close");
    model.epoch_close(CLOSE_COMPLETE);
    check(model.retry_count() == 0 && model.irq_status[IrqRetryDrop],
          "complete close drops retries");
  endtask

  // ==========================================================================
  // Log read order
  // ==========================================================================

  task automatic test_log_order();
    cist_ref_model        model;
    verdict_t             verdict;
    logic          [31:0] meta     [3];
    logic          [63:0] signature[3];
    model = new(8);
    model.epoch_open();
    model.set_cycle_limit(8'd5, 1000);

    for (int i = 0; i < 3; i++) begin
      model.now         = (i == 2) ? 500 : 100 + 10 * i;
      verdict           = make_verdict(6'(i), 8'd5, 4'd1, CAUSE_MISMATCH);
      verdict.signature = 64'(i + 1);
      void'(model.record_verdict(verdict));
      meta[i]      = log_meta_word(model.log[i]);
      signature[i] = verdict.signature;
    end
    check(model.log[0].at == 100 && model.log[2].at == 500, "entry times");

    // Close entries may swap, distant ones may not
    check(model.log_take(meta[1], 32'd100, signature[1], 32'd900, 20) == "", "close entries swap");
    check(model.log_take(meta[2], 32'd100, signature[2], 32'd900, 20) != "",
          "distant entries swap");
    check(model.log_count() == 1, "taken entries leave the model");
    check(model.log_take(meta[0], 32'd100, signature[0], 32'd1001, 20) != "",
          "cycles past the limit");
    check(model.log_take(meta[0], 32'd99, signature[0], 32'd900, 20) != "", "wrong retire count");
    check(model.log_take(meta[0], 32'd100, signature[0], 32'd900, 20) == "", "exact entry");
    check(model.log_count() == 0, "log empty");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    test_crc_and_fold();
    test_classes();
    test_pass_maps();
    test_retry_and_log();
    test_fault_outcomes();
    test_retry_depth();
    test_retry_full();
    test_picks();
    test_log_order();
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
