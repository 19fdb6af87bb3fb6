// ============================================================================
// cist_ref_pkg.sv : reference model of compactor and fault manager
// ============================================================================

package cist_ref_pkg;

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================

  localparam int unsigned MaxCores = 64;
  localparam int unsigned NumSnippets = 256;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned RetryDepth = 16;
  localparam int unsigned RetiredWidth = 20;
  localparam int unsigned CyclesWidth = 22;
  localparam int unsigned LostMax = 65535;
  localparam logic [63:0] MisrFeedback = 64'h1B;
  localparam logic [31:0] CrcPolynomial = 32'h82F6_3B78;

  typedef enum logic [1:0] {
    CAUSE_PASS     = 2'd0,
    CAUSE_MISMATCH = 2'd1,
    CAUSE_HANG     = 2'd2,
    CAUSE_ERRANT   = 2'd3
  } cause_e;

  typedef enum logic [1:0] {
    CLASS_PASS      = 2'd0,
    CLASS_FIRST     = 2'd1,
    CLASS_TRANSIENT = 2'd2,
    CLASS_PERMANENT = 2'd3
  } class_e;

  // Interrupt bits
  localparam int unsigned IrqEpochDone = 0;
  localparam int unsigned IrqEpochMissed = 1;
  localparam int unsigned IrqImageBad = 2;
  localparam int unsigned IrqQuarantine = 3;
  localparam int unsigned IrqLog = 4;
  localparam int unsigned IrqLogOverflow = 5;
  localparam int unsigned IrqRetryDrop = 6;

  typedef logic [5:0] core_t;

  typedef enum int unsigned {
    CLOSE_COMPLETE,
    CLOSE_DEADLINE,
    CLOSE_SOFTWARE
  } close_e;

  // ==========================================================================
  // CRC-32C
  // ==========================================================================

  // Raw register update, without the initial value or final inversion
  function automatic logic [31:0] crc32c_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'h0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? ((value >> 1) ^ CrcPolynomial) : (value >> 1);
    end
    return value;
  endfunction

  function automatic logic [31:0] crc32c(byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) crc = crc32c_byte(crc, bytes[i]);
    return ~crc;
  endfunction

  // ==========================================================================
  // Compactor
  // ==========================================================================

  function automatic logic [63:0] misr_step(logic [63:0] state, logic [63:0] word);
    return {state[62:0], 1'b0} ^ (state[63] ? MisrFeedback : 64'h0) ^ word;
  endfunction

  // Classes share the package file with the functions they use
  /* verilator lint_off DECLFILENAME */
  class cist_ref_compactor;
    logic [63:0] retire_state;
    logic [63:0] store_state;
    int unsigned retires;
    int unsigned beats;

    function new();
      clear();
    endfunction

    function void clear();
      retire_state = '0;
      store_state  = '0;
      retires      = 0;
      beats        = 0;
    endfunction

    function void fold_retire(logic [63:0] pc, logic [4:0] rd, logic wen, logic [63:0] data);
      logic [63:0] first;
      logic [63:0] second;
      logic        write;
      write        = wen && (rd != 5'd0);
      first        = pc ^ {write, (write ? rd : 5'd0), 58'b0};
      second       = write ? data : 64'h0;
      retire_state = misr_step(misr_step(retire_state, first), second);
      retires++;
    endfunction

    function void fold_store(logic [39:0] addr, logic [63:0] data, logic [7:0] strb);
      logic [63:0] mask;
      for (int lane = 0; lane < 8; lane++) mask[lane*8+:8] = {8{strb[lane]}};
      store_state = misr_step(misr_step(store_state, {8'h0, addr, 8'h0, strb}), data & mask);
      beats++;
    endfunction

    function logic [63:0] signature();
      return retire_state ^ {store_state[31:0], store_state[63:32]};
    endfunction
  endclass

  // ==========================================================================
  // Snippet traces
  // ==========================================================================

  typedef struct {
    logic [63:0] pc;
    logic [31:0] insn;
    logic [4:0]  rd;
    logic        wen;
    logic [63:0] wdata;
    byte         kind;
    logic [39:0] addr;
    logic [63:0] data;
    int unsigned size;
  } trace_entry_t;

  typedef trace_entry_t trace_t[$];

  // Returns an empty string on success, otherwise the reason
  function automatic string read_trace(string path, ref trace_t trace);
    int           file;
    int           line_number;
    string        line;
    string        kind;
    trace_entry_t entry;

    trace.delete();
    file = $fopen(path, "r");
    if (file == 0) return $sformatf("cannot open %s", path);

    line_number = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      if (line.len() < 2) continue;
      if ($sscanf(
              line,
              "%h %h %h %h %h %s %h %h %h",
              entry.pc,
              entry.insn,
              entry.rd,
              entry.wen,
              entry.wdata,
              kind,
              entry.addr,
              entry.data,
              entry.size
          ) != 9) begin
        $fclose(file);
        return $sformatf("%s:%0d: malformed line", path, line_number);
      end
      entry.kind = kind.getc(0);
      if (!(entry.kind inside {"-", "L", "S"}) ||
          (entry.kind == "S" && !(entry.size inside {1, 2, 4, 8}))) begin
        $fclose(file);
        return $sformatf("%s:%0d: bad access kind or size", path, line_number);
      end
      trace.push_back(entry);
    end
    $fclose(file);
    if (trace.size() == 0) return $sformatf("%s: no retired instruction", path);
    return "";
  endfunction

  // One aligned write beat per store, data placed on its byte lanes
  function automatic void store_beat(trace_entry_t entry, output logic [39:0] addr,
                                     output logic [63:0] data, output logic [7:0] strb);
    logic [2:0] offset;
    offset = entry.addr[2:0];
    addr   = entry.addr;
    data   = entry.data << (8 * offset);
    strb   = 8'((32'h1 << entry.size) - 1) << offset;
  endfunction

  function automatic logic [63:0] trace_signature(trace_t trace);
    cist_ref_compactor        compactor;
    logic              [39:0] addr;
    logic              [63:0] data;
    logic              [ 7:0] strb;

    compactor = new();
    foreach (trace[i]) begin
      compactor.fold_retire(trace[i].pc, trace[i].rd, trace[i].wen, trace[i].wdata);
      if (trace[i].kind == "S") begin
        store_beat(trace[i], addr, data, strb);
        compactor.fold_store(addr, data, strb);
      end
    end
    return compactor.signature();
  endfunction

  // ==========================================================================
  // Core faults
  // ==========================================================================

  typedef enum int unsigned {
    CORE_OK,
    CORE_STUCK_BIT,
    CORE_WRONG_TARGET,
    CORE_HANG,
    CORE_ERRANT_STORE
  } core_fault_e;

  // A wrong target skews every PC after the first taken branch or jump at or
  // past retire 'after'. A hang stops retiring after 'after' retires. The
  // errant store is the store numbered 'store_index' from zero.
  typedef struct {
    core_fault_e kind;
    int unsigned bit_index;
    bit          bit_value;
    int unsigned after;
    int unsigned store_index;
    logic [63:0] pc_skew;
  } core_fault_t;

  // Cycles is zero where the run length decides it
  typedef struct {
    cause_e      cause;
    logic [63:0] signature;
    int unsigned retired;
    int unsigned cycles;
  } run_outcome_t;

  function automatic core_fault_t no_fault();
    core_fault_t fault;
    fault.kind        = CORE_OK;
    fault.bit_index   = 0;
    fault.bit_value   = 1'b0;
    fault.after       = 0;
    fault.store_index = 0;
    fault.pc_skew     = 64'h8;
    return fault;
  endfunction

  function automatic string fault_name(core_fault_e kind);
    case (kind)
      CORE_STUCK_BIT:    return "stuck bit";
      CORE_WRONG_TARGET: return "branch target";
      CORE_HANG:         return "hang";
      CORE_ERRANT_STORE: return "errant store";
      default:           return "none";
    endcase
  endfunction

  function automatic bit taken_after(trace_t trace, int unsigned position);
    return position + 1 < trace.size() && trace[position+1].pc != trace[position].pc + 64'd4;
  endfunction

  // Outcome of one run of a trace on a core carrying the fault
  function automatic run_outcome_t predict_run(trace_t trace, core_fault_t fault,
                                               logic [63:0] golden, int unsigned cycle_limit);
    cist_ref_compactor        compactor;
    run_outcome_t             outcome;
    logic              [39:0] addr;
    logic              [63:0] data;
    logic              [ 7:0] strb;
    logic              [63:0] pc;
    logic              [63:0] wdata;
    int unsigned              stores;
    bit                       skewed;

    compactor = new();
    stores    = 0;
    skewed    = 1'b0;
    outcome   = '{cause: CAUSE_PASS, signature: '0, retired: 0, cycles: 0};

    foreach (trace[i]) begin
      if (trace[i].kind == "S") begin
        if (fault.kind == CORE_ERRANT_STORE && stores == fault.store_index) begin
          outcome.cause     = CAUSE_ERRANT;
          outcome.signature = compactor.signature();
          outcome.retired   = i;
          return outcome;
        end
        store_beat(trace[i], addr, data, strb);
        compactor.fold_store(addr, data, strb);
        stores++;
      end

      // The store of the stalled instruction has already been accepted
      if (fault.kind == CORE_HANG && i == fault.after) begin
        outcome.cause     = CAUSE_HANG;
        outcome.signature = compactor.signature();
        outcome.retired   = i;
        outcome.cycles    = cycle_limit;
        return outcome;
      end

      pc    = trace[i].pc;
      wdata = trace[i].wdata;
      if (fault.kind == CORE_STUCK_BIT && trace[i].wen) wdata[fault.bit_index] = fault.bit_value;
      if (skewed) pc = pc + fault.pc_skew;
      compactor.fold_retire(pc, trace[i].rd, trace[i].wen, wdata);
      if (fault.kind == CORE_WRONG_TARGET && !skewed && i >= fault.after && taken_after(trace, i))
        skewed = 1'b1;
    end

    outcome.signature = compactor.signature();
    outcome.cause     = (outcome.signature == golden) ? CAUSE_PASS : CAUSE_MISMATCH;
    outcome.retired   = trace.size();
    return outcome;
  endfunction

  // ==========================================================================
  // Verdicts and log entries
  // ==========================================================================

  typedef struct {
    core_t       core;
    logic [7:0]  snippet;
    logic [3:0]  epoch;
    cause_e      cause;
    logic [63:0] signature;
    int unsigned retired;
    int unsigned cycles;
  } verdict_t;

  typedef struct {
    core_t                   core;
    logic [7:0]              snippet;
    logic [3:0]              epoch;
    cause_e                  cause;
    class_e                  cls;
    logic [RetiredWidth-1:0] retired;
    logic [CyclesWidth-1:0]  cycles;
    logic [63:0]             signature;
    longint unsigned         at;
  } log_entry_t;

  typedef struct {
    logic [7:0]      snippet;
    longint unsigned at;
  } retry_entry_t;

  typedef enum logic [2:0] {
    STATUS_NEW      = 3'd0,
    STATUS_GOOD     = 3'd1,
    STATUS_CRC_ERR  = 3'd2,
    STATUS_AXI_ERR  = 3'd3,
    STATUS_BAD_DESC = 3'd4
  } desc_status_e;

  function automatic int unsigned saturate(int unsigned value, int unsigned width);
    int unsigned limit;
    limit = (1 << width) - 1;
    return (value > limit) ? limit : value;
  endfunction

  function automatic logic [31:0] log_meta_word(log_entry_t entry);
    return {10'h0, entry.cls, entry.cause, entry.epoch, entry.snippet, entry.core};
  endfunction

  // Verdict metadata flit: LOG_META fields with retired and cycle counts
  function automatic logic [63:0] verdict_meta_word(verdict_t verdict, class_e verdict_class);
    logic [63:0] word;
    word        = '0;
    word[5:0]   = verdict.core;
    word[13:6]  = verdict.snippet;
    word[17:14] = verdict.epoch;
    word[19:18] = verdict.cause;
    word[21:20] = verdict_class;
    word[41:22] = RetiredWidth'(saturate(verdict.retired, RetiredWidth));
    word[63:42] = CyclesWidth'(saturate(verdict.cycles, CyclesWidth));
    return word;
  endfunction

  // ==========================================================================
  // Classification and fault manager
  // ==========================================================================

  class cist_ref_model;
    int unsigned            num_cores;

    // Core domain
    bit                     quarantine            [   MaxCores];
    bit                     suspect_valid         [   MaxCores];
    logic            [ 7:0] suspect_snippet       [   MaxCores];

    // Epochs and pass maps
    bit                     epoch_active;
    logic            [ 3:0] epoch_tag;
    int unsigned            epoch_count;
    logic            [63:0] pass_current          [NumSnippets];
    logic            [63:0] pass_previous         [NumSnippets];

    // Retry queue, syndrome log and interrupts
    retry_entry_t           retry_queue           [          $];
    log_entry_t             log                   [          $];
    int unsigned            log_lost;
    logic            [31:0] irq_status;

    // Descriptor table as the sequencer sees it
    bit                     desc_enable           [NumSnippets];
    logic            [ 2:0] desc_status           [NumSnippets];
    longint unsigned        desc_changed_at       [NumSnippets];

    // Image picks. The testbench keeps 'now' at the current cycle. An event
    // counts as settled for a pick when it lies settle_cycles before the
    // previous pick, because the specification does not say how long before
    // its first read the sequencer decides.
    longint unsigned        now;
    longint unsigned        settle_cycles;
    longint unsigned        pick_threshold;
    longint unsigned        pass_changed_at       [NumSnippets];
    longint unsigned        quarantine_changed_at;
    logic            [ 7:0] last_pick;
    bit                     last_pick_retry;
    int unsigned            picks;
    int unsigned            retry_picks;
    int unsigned            raced_picks;
    int unsigned            retry_drops;
    int unsigned            retry_refused;

    // Goldens and error counts
    logic            [63:0] golden                [NumSnippets];
    bit                     golden_known          [NumSnippets];
    int unsigned            cycle_limit           [NumSnippets];
    int unsigned            duplicate_passes;
    int unsigned            dropped_verdicts;
    int unsigned            signature_errors;

    function new(int unsigned cores = MaxCores);
      num_cores     = cores;
      now           = 0;
      settle_cycles = 500;
      foreach (golden_known[i]) begin
        golden_known[i] = 1'b0;
        cycle_limit[i]  = 0;
      end
      system_reset();
    endfunction

    // ------------------------------------------------------------------------
    // Resets
    // ------------------------------------------------------------------------

    function void system_reset();
      foreach (quarantine[i]) begin
        quarantine[i]      = 1'b0;
        suspect_valid[i]   = 1'b0;
        suspect_snippet[i] = '0;
      end
      foreach (desc_enable[i]) begin
        desc_enable[i]     = 1'b0;
        desc_status[i]     = STATUS_NEW;
        desc_changed_at[i] = now;
      end
      quarantine_changed_at = now;
      manager_reset();
      duplicate_passes = 0;
      dropped_verdicts = 0;
      signature_errors = 0;
    endfunction

    // Quarantine and suspect state live in the core domain and survive
    function void manager_reset();
      epoch_active = 1'b0;
      epoch_tag    = '0;
      epoch_count  = 0;
      foreach (pass_current[i]) begin
        pass_current[i]  = '0;
        pass_previous[i] = '0;
      end
      retry_queue.delete();
      log.delete();
      log_lost        = 0;
      irq_status      = '0;
      pick_threshold  = now;
      last_pick       = '0;
      last_pick_retry = 1'b0;
      picks           = 0;
      retry_picks     = 0;
      raced_picks     = 0;
      retry_drops     = 0;
      retry_refused   = 0;
      foreach (pass_changed_at[i]) pass_changed_at[i] = now;
    endfunction

    // ------------------------------------------------------------------------
    // Configuration and software requests
    // ------------------------------------------------------------------------

    function void set_golden(logic [7:0] snippet, logic [63:0] signature);
      golden[snippet]       = signature;
      golden_known[snippet] = 1'b1;
    endfunction

    function void set_cycle_limit(logic [7:0] snippet, int unsigned limit);
      cycle_limit[snippet] = limit;
    endfunction

    // Any descriptor write sets the status to NEW
    function void descriptor_write(logic [7:0] snippet, bit enable);
      desc_enable[snippet]     = enable;
      desc_status[snippet]     = STATUS_NEW;
      desc_changed_at[snippet] = now;
    endfunction

    function void quarantine_set(core_t core);
      quarantine[core]      = 1'b1;
      quarantine_changed_at = now;
    endfunction

    function void quarantine_clear(core_t core);
      quarantine[core]      = 1'b0;
      suspect_valid[core]   = 1'b0;
      quarantine_changed_at = now;
    endfunction

    function void suspect_clear(core_t core);
      suspect_valid[core] = 1'b0;
    endfunction

    function void irq_clear(logic [31:0] mask);
      irq_status &= ~mask;
    endfunction

    function void image_bad();
      irq_status[IrqImageBad] = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Epochs
    // ------------------------------------------------------------------------

    // The tag counts on by itself. A testbench that keeps its own tag can
    // pass it instead.
    function void epoch_open(int tag = -1);
      epoch_active = 1'b1;
      epoch_tag    = (tag < 0) ? epoch_tag + 4'd1 : 4'(tag);
      epoch_count++;
      foreach (pass_current[i]) begin
        pass_current[i]    = '0;
        pass_changed_at[i] = now;
      end
      pick_threshold = now;
    endfunction

    // Called when the close has completed and the maps are swapped
    function void epoch_close(close_e reason = CLOSE_SOFTWARE);
      logic [63:0] row;
      epoch_active = 1'b0;
      foreach (pass_current[i]) begin
        row              = pass_current[i];
        pass_current[i]  = pass_previous[i];
        pass_previous[i] = row;
      end
      if (reason == CLOSE_COMPLETE) irq_status[IrqEpochDone] = 1'b1;
      if (reason == CLOSE_DEADLINE) irq_status[IrqEpochMissed] = 1'b1;

      // A complete close needs an empty retry queue, so every retry still
      // held here was dropped by the sequencer
      if (reason == CLOSE_COMPLETE) while (retry_queue.size() != 0) retry_drop();
    endfunction

    // ------------------------------------------------------------------------
    // Verdicts
    // ------------------------------------------------------------------------

    function class_e classify(core_t core, logic [7:0] snippet, cause_e cause);
      if (cause == CAUSE_PASS) begin
        if (suspect_valid[core] && suspect_snippet[core] == snippet) return CLASS_TRANSIENT;
        return CLASS_PASS;
      end
      if (suspect_valid[core]) return CLASS_PERMANENT;
      return CLASS_FIRST;
    endfunction

    // A predicted PASS must carry the golden and a MISMATCH must not
    function bit signature_consistent(verdict_t verdict);
      if (!golden_known[verdict.snippet]) return 1'b1;
      if (verdict.cause == CAUSE_PASS) return verdict.signature == golden[verdict.snippet];
      if (verdict.cause == CAUSE_MISMATCH) return verdict.signature != golden[verdict.snippet];
      return 1'b1;
    endfunction

    // Plain arguments, so that a testbench with its own cause type can call
    // it. Upper index bits are dropped as the ports would drop them.
    /* verilator lint_off UNUSEDSIGNAL */
    function class_e verdict(int unsigned core, int unsigned snippet, int unsigned epoch,
                             logic [1:0] cause, logic [63:0] signature, int unsigned retired = 0,
                             int unsigned cycles = 0);
      verdict_t outcome;
      outcome.core      = core_t'(core);
      outcome.snippet   = 8'(snippet);
      outcome.epoch     = 4'(epoch);
      outcome.cause     = cause_e'(cause);
      outcome.signature = signature;
      outcome.retired   = retired;
      outcome.cycles    = cycles;
      return record_verdict(outcome);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // The cluster classifies every verdict. The fault manager acts only on
    // verdicts of the open epoch.
    function class_e record_verdict(verdict_t outcome);
      class_e verdict_class;

      verdict_class = classify(outcome.core, outcome.snippet, outcome.cause);
      if (!signature_consistent(outcome)) signature_errors++;

      case (verdict_class)
        CLASS_TRANSIENT: suspect_valid[outcome.core] = 1'b0;
        CLASS_FIRST: begin
          suspect_valid[outcome.core]   = 1'b1;
          suspect_snippet[outcome.core] = outcome.snippet;
        end
        CLASS_PERMANENT: begin
          quarantine[outcome.core] = 1'b1;
          quarantine_changed_at    = now;
        end
        default: ;
      endcase

      if (!epoch_active || outcome.epoch != epoch_tag) begin
        dropped_verdicts++;
        return verdict_class;
      end

      case (verdict_class)
        CLASS_PASS: set_pass(outcome.core, outcome.snippet);
        CLASS_TRANSIENT: begin
          set_pass(outcome.core, outcome.snippet);
          write_log(outcome, verdict_class);
        end
        CLASS_FIRST: begin
          retry_push(outcome.snippet);
          write_log(outcome, verdict_class);
        end
        default: begin
          write_log(outcome, verdict_class);
          irq_status[IrqQuarantine] = 1'b1;
        end
      endcase
      return verdict_class;
    endfunction

    // A bit is set only while clear, so a repeated verdict is counted, not recorded
    function void set_pass(core_t core, logic [7:0] snippet);
      if (pass_current[snippet][core]) begin
        duplicate_passes++;
      end else begin
        pass_current[snippet][core] = 1'b1;
        pass_changed_at[snippet]    = now;
      end
    endfunction

    function void write_log(verdict_t outcome, class_e verdict_class);
      log_entry_t entry;
      if (log.size() >= LogDepth) begin
        if (log_lost < LostMax) log_lost++;
        irq_status[IrqLogOverflow] = 1'b1;
        return;
      end
      entry.core      = outcome.core;
      entry.snippet   = outcome.snippet;
      entry.epoch     = outcome.epoch;
      entry.cause     = outcome.cause;
      entry.cls       = verdict_class;
      entry.retired   = RetiredWidth'(saturate(outcome.retired, RetiredWidth));
      entry.cycles    = CyclesWidth'(saturate(outcome.cycles, CyclesWidth));
      entry.signature = outcome.signature;
      entry.at        = now;
      log.push_back(entry);
      irq_status[IrqLog] = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Retry queue
    // ------------------------------------------------------------------------

    function bit retry_queued(logic [7:0] snippet);
      foreach (retry_queue[i]) if (retry_queue[i].snippet == snippet) return 1'b1;
      return 1'b0;
    endfunction

    // A snippet already queued, or a full queue, takes no new entry. A
    // refused snippet sets no interrupt and is not queued when room frees.
    function void retry_push(logic [7:0] snippet);
      if (retry_queued(snippet)) return;
      if (retry_queue.size() >= RetryDepth) begin
        retry_refused++;
        return;
      end
      retry_queue.push_back('{snippet: snippet, at: now});
    endfunction

    function int unsigned retry_count();
      return retry_queue.size();
    endfunction

    function logic [7:0] retry_head();
      return (retry_queue.size() != 0) ? retry_queue[0].snippet : 8'h0;
    endfunction

    // The sequencer took the head for a window
    function logic [7:0] retry_pop();
      retry_entry_t entry;
      if (retry_queue.size() == 0) return 8'h0;
      entry = retry_queue.pop_front();
      return entry.snippet;
    endfunction

    // The head failed its check or its image came back bad
    function void retry_drop();
      void'(retry_pop());
      irq_status[IrqRetryDrop] = 1'b1;
      retry_drops++;
    endfunction

    // ------------------------------------------------------------------------
    // Image picks
    // ------------------------------------------------------------------------

    function bit settled(longint unsigned at, longint unsigned threshold);
      return at + settle_cycles <= threshold;
    endfunction

    // 2 the sequencer must accept the snippet, 0 it must refuse it, 1 either
    function int unsigned choosable(logic [7:0] snippet, longint unsigned threshold);
      bit              usable;
      bit              needed;
      bit              desc_settled;
      bit              need_settled;
      longint unsigned need_changed;

      usable = desc_enable[snippet] && (desc_status[snippet] inside {STATUS_NEW, STATUS_GOOD});
      needed = need_mask(snippet) != 64'h0;
      desc_settled = settled(desc_changed_at[snippet], threshold);
      need_changed = pass_changed_at[snippet];
      if (quarantine_changed_at > need_changed) need_changed = quarantine_changed_at;
      need_settled = settled(need_changed, threshold);

      if (!usable && desc_settled) return 0;
      if (!needed && need_settled) return 0;

      // Passes reach the model before the design, so a need mask the model
      // still sees as not empty is not empty in the design either
      if (usable && desc_settled && needed) return 2;
      return 1;
    endfunction

    // Called on the first read of an image. Retries ahead of the pick that the
    // sequencer went past are dropped; a settled retry that the sequencer had
    // to take and did not is reported. Returns an empty string when the pick
    // agrees with the model.
    function string image_pick(logic [7:0] snippet);
      string           problem;
      retry_entry_t    head;
      bit              retry;
      longint unsigned threshold;

      problem   = "";
      retry     = 1'b0;
      threshold = pick_threshold;
      picks++;

      while (retry_queue.size() != 0) begin
        head = retry_queue[0];
        if (head.snippet == snippet) begin
          retry = 1'b1;
          break;
        end
        if (!settled(head.at, threshold)) begin
          raced_picks++;
          break;
        end
        if (choosable(head.snippet, threshold) == 2) begin
          problem = $sformatf(
              "snippet %0d picked while the retry of snippet %0d, queued at %0d, was due",
              snippet,
              head.snippet,
              head.at
          );
          break;
        end
        retry_drop();
      end

      if (retry) begin
        void'(retry_pop());
        retry_picks++;
      end
      if (problem == "" && choosable(snippet, threshold) == 0)
        problem = $sformatf(
            "snippet %0d picked although disabled, bad or needed by no core", snippet
        );

      last_pick       = snippet;
      last_pick_retry = retry;
      pick_threshold  = now;
      return problem;
    endfunction

    // End of a fetch. A retry whose image comes back bad is dropped.
    function void image_result(logic [7:0] snippet, logic [2:0] status);
      desc_status[snippet]     = status;
      desc_changed_at[snippet] = now;
      if (status == STATUS_GOOD) return;
      irq_status[IrqImageBad] = 1'b1;
      if (snippet == last_pick && last_pick_retry) begin
        irq_status[IrqRetryDrop] = 1'b1;
        retry_drops++;
        last_pick_retry = 1'b0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Queries
    // ------------------------------------------------------------------------

    function bit quarantined(core_t core);
      return quarantine[core];
    endfunction

    function logic [63:0] core_mask();
      return (num_cores >= 64) ? '1 : ((64'h1 << num_cores) - 1);
    endfunction

    function logic [63:0] quarantine_mask();
      logic [63:0] mask;
      mask = '0;
      for (int unsigned core = 0; core < num_cores; core++) mask[core] = quarantine[core];
      return mask;
    endfunction

    function logic [63:0] eligible_mask();
      return ~quarantine_mask() & core_mask();
    endfunction

    function logic [63:0] need_mask(logic [7:0] snippet);
      return ~pass_current[snippet] & eligible_mask();
    endfunction

    function logic [63:0] pass_row(logic [7:0] snippet, bit previous);
      return previous ? pass_previous[snippet] : pass_current[snippet];
    endfunction

    function int unsigned log_count();
      return log.size();
    endfunction

    function bit log_head(output log_entry_t entry);
      if (log.size() == 0) return 1'b0;
      entry = log[0];
      return 1'b1;
    endfunction

    function void log_pop();
      if (log.size() != 0) void'(log.pop_front());
    endfunction

    // Counts that timing decides are held as zero and only range-checked
    function bit log_matches(log_entry_t entry, logic [31:0] meta, logic [31:0] counts,
                             logic [63:0] signature, logic [31:0] cycles);
      int unsigned limit;
      if (meta != log_meta_word(entry) || counts != {12'h0, entry.retired}) return 1'b0;
      if (signature != entry.signature) return 1'b0;
      if (entry.cycles != '0) return cycles == {10'h0, entry.cycles};
      limit = cycle_limit[entry.snippet];
      return cycles[31:22] == '0 && cycles != 0 && (limit == 0 || cycles <= limit);
    endfunction

    function int log_find(logic [31:0] meta, logic [31:0] counts, logic [63:0] signature,
                          logic [31:0] cycles);
      foreach (log[i]) if (log_matches(log[i], meta, counts, signature, cycles)) return i;
      return -1;
    endfunction

    // One entry read from the log registers and popped. It must match a held
    // entry, and no held entry written more than 'tolerance' cycles earlier
    // may still be ahead of it. The matched entry leaves the model.
    function string log_take(logic [31:0] meta, logic [31:0] counts, logic [63:0] signature,
                             logic [31:0] cycles, longint unsigned tolerance);
      int    found;
      string problem;

      found = log_find(meta, counts, signature, cycles);
      if (found < 0)
        return $sformatf(
            "log entry core %0d snippet %0d epoch %0d cause %0d class %0d retired %0d cycles %0d signature %h not predicted",
            meta[5:0],
            meta[13:6],
            meta[17:14],
            meta[19:18],
            meta[21:20],
            counts,
            cycles,
            signature
        );

      problem = "";
      for (int i = 0; i < found; i++) begin
        if (log[i].at + tolerance < log[found].at) begin
          problem = $sformatf(
              "log entry of core %0d snippet %0d read before the entry of core %0d snippet %0d, written %0d cycles earlier",
              log[found].core,
              log[found].snippet,
              log[i].core,
              log[i].snippet,
              log[found].at - log[i].at
          );
          break;
        end
      end
      log.delete(found);
      return problem;
    endfunction

    // ------------------------------------------------------------------------
    // Register views
    // ------------------------------------------------------------------------

    function logic [31:0] reg_log_status();
      return {16'(log_lost), 8'h0, 8'(log.size())};
    endfunction

    function logic [31:0] reg_log_meta();
      return (log.size() != 0) ? log_meta_word(log[0]) : 32'h0;
    endfunction

    function logic [31:0] reg_log_counts();
      return (log.size() != 0) ? {12'h0, log[0].retired} : 32'h0;
    endfunction

    function logic [31:0] reg_log_sig_lo();
      return (log.size() != 0) ? log[0].signature[31:0] : 32'h0;
    endfunction

    function logic [31:0] reg_log_sig_hi();
      return (log.size() != 0) ? log[0].signature[63:32] : 32'h0;
    endfunction

    function logic [31:0] reg_log_cycles();
      return (log.size() != 0) ? {10'h0, log[0].cycles} : 32'h0;
    endfunction

    function logic [31:0] reg_quar(bit high);
      logic [63:0] mask;
      mask = quarantine_mask();
      return high ? mask[63:32] : mask[31:0];
    endfunction

    function logic [31:0] reg_pass(logic [7:0] snippet, bit previous, bit high);
      logic [63:0] row;
      row = pass_row(snippet, previous);
      return high ? row[63:32] : row[31:0];
    endfunction

    function logic [31:0] reg_epoch_count();
      return epoch_count;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
