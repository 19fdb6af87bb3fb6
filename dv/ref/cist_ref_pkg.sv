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
  } log_entry_t;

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
    int unsigned        num_cores;

    // Core domain
    bit                 quarantine       [   MaxCores];
    bit                 suspect_valid    [   MaxCores];
    logic        [ 7:0] suspect_snippet  [   MaxCores];

    // Epochs and pass maps
    bit                 epoch_active;
    logic        [ 3:0] epoch_tag;
    int unsigned        epoch_count;
    logic        [63:0] pass_current     [NumSnippets];
    logic        [63:0] pass_previous    [NumSnippets];

    // Retry queue, syndrome log and interrupts
    logic        [ 7:0] retry_queue      [          $];
    log_entry_t         log              [          $];
    int unsigned        log_lost;
    logic        [31:0] irq_status;

    // Goldens and error counts
    logic        [63:0] golden           [NumSnippets];
    bit                 golden_known     [NumSnippets];
    int unsigned        duplicate_passes;
    int unsigned        dropped_verdicts;
    int unsigned        signature_errors;

    function new(int unsigned cores = MaxCores);
      num_cores = cores;
      foreach (golden_known[i]) golden_known[i] = 1'b0;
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
      log_lost   = 0;
      irq_status = '0;
    endfunction

    // ------------------------------------------------------------------------
    // Configuration and software requests
    // ------------------------------------------------------------------------

    function void set_golden(logic [7:0] snippet, logic [63:0] signature);
      golden[snippet]       = signature;
      golden_known[snippet] = 1'b1;
    endfunction

    function void quarantine_set(core_t core);
      quarantine[core] = 1'b1;
    endfunction

    function void quarantine_clear(core_t core);
      quarantine[core]    = 1'b0;
      suspect_valid[core] = 1'b0;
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
      foreach (pass_current[i]) pass_current[i] = '0;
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
        CLASS_PERMANENT: quarantine[outcome.core] = 1'b1;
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
          if (!retry_queued(outcome.snippet)) retry_queue.push_back(outcome.snippet);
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
      if (pass_current[snippet][core]) duplicate_passes++;
      else pass_current[snippet][core] = 1'b1;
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
      log.push_back(entry);
      irq_status[IrqLog] = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Retry queue
    // ------------------------------------------------------------------------

    function bit retry_queued(logic [7:0] snippet);
      foreach (retry_queue[i]) if (retry_queue[i] == snippet) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned retry_count();
      return retry_queue.size();
    endfunction

    function logic [7:0] retry_head();
      return (retry_queue.size() != 0) ? retry_queue[0] : 8'h0;
    endfunction

    // The sequencer took the head for a window
    function logic [7:0] retry_pop();
      return (retry_queue.size() != 0) ? retry_queue.pop_front() : 8'h0;
    endfunction

    // The head failed its check or its image came back bad
    function void retry_drop();
      void'(retry_pop());
      irq_status[IrqRetryDrop] = 1'b1;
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
