// ============================================================================
// cist_tb_pkg.sv : testbench settings, snippets and checks
// ============================================================================

package cist_tb_pkg;

  // --------------------------------------------------------------------------
  // Fixed test configuration
  // --------------------------------------------------------------------------
  localparam logic [39:0] TEST_BASE = 40'h00_8000_0000;
  localparam logic [39:0] SCR_BASE = 40'h00_8001_0000;
  localparam logic [39:0] LIB_BASE = 40'h01_0000_0000;
  localparam int unsigned LIB_STRIDE = 4096;
  localparam logic [39:0] NET_BASE = 40'h40_0000_0000;
  localparam logic [39:0] ERRANT_ADDR = 40'h7f_0000_0100;
  localparam int unsigned CORES_PER_CLUSTER = 4;
  localparam int unsigned ABORT_LIMIT = 48;
  localparam int unsigned DELIVERY_BUDGET = 530;
  localparam int unsigned ERROR_LIMIT = 25;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_PARAMS = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_WINDOW_LEN = 16'h0010;
  localparam logic [15:0] REG_EPOCH_DEADLINE = 16'h0014;
  localparam logic [15:0] REG_TEST_BASE_LO = 16'h0018;
  localparam logic [15:0] REG_TEST_BASE_HI = 16'h001C;
  localparam logic [15:0] REG_SCR_BASE_LO = 16'h0020;
  localparam logic [15:0] REG_SCR_BASE_HI = 16'h0024;
  localparam logic [15:0] REG_RST_PULSE = 16'h0028;
  localparam logic [15:0] REG_DRAIN_LIMIT = 16'h002C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] REG_ROT_LEN = 16'h0040;
  localparam logic [15:0] REG_EPOCH_COUNT = 16'h0044;
  localparam logic [15:0] REG_VERSION = 16'h0048;
  localparam logic [15:0] REG_QUAR_LO = 16'h0050;
  localparam logic [15:0] REG_QUAR_HI = 16'h0054;
  localparam logic [15:0] REG_QUAR_SET = 16'h0058;
  localparam logic [15:0] REG_QUAR_CLR = 16'h005C;
  localparam logic [15:0] REG_SUSPECT_CLR = 16'h0060;
  localparam logic [15:0] REG_LOG_STATUS = 16'h0070;
  localparam logic [15:0] REG_LOG_META = 16'h0074;
  localparam logic [15:0] REG_LOG_COUNTS = 16'h0078;
  localparam logic [15:0] REG_LOG_SIG_LO = 16'h007C;
  localparam logic [15:0] REG_LOG_SIG_HI = 16'h0080;
  localparam logic [15:0] REG_LOG_POP = 16'h0084;
  localparam logic [15:0] REG_LOG_CYCLES = 16'h0088;
  localparam logic [15:0] REG_PASS_SEL = 16'h0090;
  localparam logic [15:0] REG_PASS_LO = 16'h0094;
  localparam logic [15:0] REG_PASS_HI = 16'h0098;
  localparam logic [15:0] REG_ROT_TABLE = 16'h0400;
  localparam logic [15:0] REG_DESC = 16'h1000;

  localparam logic [31:0] ID_VALUE = 32'h4349_5354;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;

  localparam logic [31:0] CTRL_TEST_EN = 32'h1;
  localparam logic [31:0] CTRL_EPOCH_AUTO = 32'h2;
  localparam logic [31:0] CTRL_EPOCH_OPEN = 32'h4;
  localparam logic [31:0] CTRL_EPOCH_CLOSE = 32'h8;

  // Interrupt causes
  localparam int unsigned IRQ_EPOCH_DONE = 0;
  localparam int unsigned IRQ_EPOCH_MISSED = 1;
  localparam int unsigned IRQ_IMAGE_BAD = 2;
  localparam int unsigned IRQ_QUARANTINE = 3;
  localparam int unsigned IRQ_LOG = 4;
  localparam int unsigned IRQ_LOG_OVERFLOW = 5;
  localparam int unsigned IRQ_RETRY_DROP = 6;

  // Descriptor status
  localparam logic [2:0] DESC_NEW = 3'd0;
  localparam logic [2:0] DESC_GOOD = 3'd1;
  localparam logic [2:0] DESC_CRC_ERR = 3'd2;
  localparam logic [2:0] DESC_AXI_ERR = 3'd3;
  localparam logic [2:0] DESC_BAD_DESC = 3'd4;

  // --------------------------------------------------------------------------
  // AXI encodings
  // --------------------------------------------------------------------------
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // --------------------------------------------------------------------------
  // Run outcomes as the log encodes them
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CAUSE_PASS     = 2'd0,
    CAUSE_MISMATCH = 2'd1,
    CAUSE_HANG     = 2'd2,
    CAUSE_ERRANT   = 2'd3
  } cause_e;

  typedef enum int {
    FAULT_NONE,
    FAULT_STUCK,
    FAULT_BRANCH,
    FAULT_HANG,
    FAULT_ERRANT
  } fault_e;

  // Directed job requests of the dispatcher, and where a claim was when aborted
  typedef enum int {
    ABORT_NONE,
    ABORT_GRANT,
    ABORT_DRAIN,
    ABORT_INIT,
    ABORT_RUN
  } abort_plan_e;

  typedef enum int {
    STAGE_EARLY,
    STAGE_INIT,
    STAGE_RUN,
    STAGE_END
  } stage_e;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_LOAD,
    KIND_STORE
  } kind_e;

  typedef struct packed {
    logic [63:0] pc;
    logic [31:0] insn;
    logic [4:0]  rd;
    logic        wen;
    logic [63:0] wdata;
    kind_e       kind;
    logic [39:0] addr;
    logic [63:0] data;
    logic [3:0]  size;
  } trace_entry_t;

  typedef struct packed {
    cause_e      cause;
    logic [63:0] signature;
    int unsigned retired;
    bit          cycles_known;
    int unsigned cycles;
  } prediction_t;

  // --------------------------------------------------------------------------
  // Run bookkeeping
  // --------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  string test_name = "unnamed";

  function automatic void tb_error(string message);
    errors++;
    $display("ERROR %0d @%0d: %s", errors, cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("too many errors, stopping");
      $display("FAIL %s", test_name);
      $fatal(1);
    end
  endfunction

  function automatic void tb_check(bit condition, string message);
    checks++;
    if (!condition) tb_error(message);
  endfunction

  function automatic void tb_finish();
    if (checks == 0) begin
      errors++;
      $display("ERROR: the test made no checks");
    end
    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s", test_name);
      $fatal(1);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Pseudo-random numbers
  // --------------------------------------------------------------------------
  // xorshift64* so that both simulators draw the same numbers for one seed
  class cist_tb_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned value;
      if (limit == 0) return 0;
      value = next() >> 32;
      return int'(value % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function int unsigned exponential(real mean);
      real uniform;
      uniform = (real'(next() >> 11) + 1.0) / 9007199254740992.0;
      return int'(-mean * $ln(uniform));
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Text helpers
  // --------------------------------------------------------------------------
  function automatic bit read_line(int fd, output string line);
    int status;
    line   = "";
    status = $fgets(line, fd);
    return status != 0;
  endfunction

  function automatic string directory_of(string path);
    for (int i = path.len() - 1; i >= 0; i--) if (path[i] == "/") return path.substr(0, i);
    return "";
  endfunction

  // --------------------------------------------------------------------------
  // Injected core faults
  // --------------------------------------------------------------------------
  class cist_tb_fault;
    fault_e             kind        = FAULT_NONE;
    int unsigned        bit_index   = 0;
    bit                 bit_value   = 1'b0;
    int unsigned        after       = 0;
    int unsigned        store_index = 0;
    int                 runs_left   = -1;
    logic        [63:0] pc_skew     = 64'h8;

    function bit active();
      return kind != FAULT_NONE && runs_left != 0;
    endfunction

    function string describe();
      case (kind)
        FAULT_STUCK:  return $sformatf("stuck bit %0d at %0d", bit_index, bit_value);
        FAULT_BRANCH: return $sformatf("wrong branch target after %0d retires", after);
        FAULT_HANG:   return $sformatf("hang after %0d retires", after);
        FAULT_ERRANT: return $sformatf("errant store %0d", store_index);
        default:      return "none";
      endcase
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Per-core settings and results, reachable from the tests by core number
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_CORES = 64;

  class cist_tb_core_cfg;
    cist_tb_fault    fault                = new();
    int unsigned     traffic_percent      = 0;
    int unsigned     tail_percent         = 0;
    int unsigned     late_percent         = 0;
    int unsigned     idle_percent         = 0;
    int unsigned     max_reads            = 4;
    int unsigned     max_writes           = 2;
    int unsigned     ready_percent        = 80;
    int unsigned     dual_percent         = 50;
    int unsigned     stall_percent        = 20;
    int unsigned     junk_percent         = 30;
    bit              abort_last_retire    = 1'b0;
    longint unsigned kick_cycle           = '1;

    int unsigned     boots;
    int unsigned     verdicts;
    int unsigned     aborted_runs;
    int unsigned     job_reads;
    int unsigned     job_writes;
    int unsigned     fetches;
    int unsigned     code_errors;
    int unsigned     load_errors;
    int unsigned     last_retire_aborts;
    int unsigned     last_retire_snippet;
    longint unsigned kick_taken_cycle;
    int unsigned     outstanding;
    int unsigned     busy_at_grant;
  endclass

  class cist_tb_net_cfg;
    int unsigned     latency_min     = 2;
    int unsigned     latency_max     = 12;
    int unsigned     ready_percent   = 80;
    int unsigned     gap_percent     = 20;
    longint unsigned stall_until     = 0;
    int unsigned     stray_requests  = 0;

    int unsigned     reads_done;
    int unsigned     writes_done;
    int unsigned     leaks;
    int unsigned     strays_sent;
    int unsigned     drain_requests;
  endclass

  longint unsigned base_seed = 1;
  cist_tb_core_cfg core_cfgs[MAX_CORES];
  cist_tb_net_cfg net_cfgs[2*MAX_CORES];

  function automatic cist_tb_core_cfg core_cfg(int unsigned core);
    if (core_cfgs[core] == null) core_cfgs[core] = new();
    return core_cfgs[core];
  endfunction

  function automatic cist_tb_net_cfg net_cfg(int unsigned core, bit data_port);
    if (net_cfgs[2*core+data_port] == null) net_cfgs[2*core+data_port] = new();
    return net_cfgs[2*core+data_port];
  endfunction

  // --------------------------------------------------------------------------
  // Compactor of the reference model, fed with bus-level words
  // --------------------------------------------------------------------------
  class cist_tb_misr;
    cist_ref_pkg::cist_ref_compactor compactor;

    function new();
      compactor = new();
    endfunction

    function void reset();
      compactor = new();
    endfunction

    function void retire(logic [63:0] pc, logic [4:0] rd, logic wen, logic [63:0] data);
      compactor.fold_retire(pc, rd, wen, data);
    endfunction

    function void store(logic [39:0] addr, logic [63:0] data, logic [7:0] strb);
      compactor.fold_store(addr, data, strb);
    endfunction

    // A trace store as the core puts it on the bus: one beat at the byte address
    function void store_entry(trace_entry_t entry);
      logic [2:0] shift = entry.addr[2:0];
      logic [7:0] strobe = 8'((16'(1) << entry.size) - 16'(1)) << shift;
      store(entry.addr, entry.data << (8 * shift), strobe);
    endfunction

    function logic [63:0] signature();
      return compactor.signature();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Snippet image, header and trace
  // --------------------------------------------------------------------------
  class cist_tb_snippet;
    string               name;
    int unsigned         index;
    byte unsigned        image        [$];
    int unsigned         length;
    int unsigned         entry_off;
    int unsigned         tmpl_off;
    int unsigned         tmpl_len;
    int unsigned         retire_count;
    int unsigned         cycle_limit;
    logic         [31:0] crc;
    logic         [63:0] golden;
    trace_entry_t        trace        [$];

    function logic [63:0] word(int unsigned offset);
      logic [63:0] value = '0;
      for (int i = 7; i >= 0; i--) value = {value[55:0], image[offset+i]};
      return value;
    endfunction

    function logic [127:0] beat(int unsigned offset);
      return {word(offset + 8), word(offset)};
    endfunction

    function bit load(string directory, string snippet_name, int unsigned library_index);
      int                  fd;
      string               line;
      string               key;
      string               kind;
      logic         [63:0] value;
      logic         [63:0] header_word;
      trace_entry_t        entry;
      int                  items;
      logic         [63:0] pc;
      logic         [31:0] insn;
      logic         [ 4:0] rd;
      logic                wen;
      logic         [63:0] wdata;
      logic         [39:0] addr;
      logic         [63:0] data;
      logic         [ 3:0] size;

      name = snippet_name;
      index = library_index;

      fd = $fopen({directory, name, ".img.hex"}, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s%s.img.hex", directory, name));
        return 0;
      end
      while (read_line(
          fd, line
      )) begin
        if ($sscanf(line, "%h", value) != 1) continue;
        for (int i = 0; i < 8; i++) image.push_back(value[8*i+:8]);
      end
      $fclose(fd);

      fd = $fopen({directory, name, ".meta"}, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s%s.meta", directory, name));
        return 0;
      end
      while (read_line(
          fd, line
      )) begin
        if ($sscanf(line, "%s 0x%h", key, value) != 2) continue;
        case (key)
          "length":       length = int'(value);
          "crc":          crc = value[31:0];
          "entry_off":    entry_off = int'(value);
          "tmpl_off":     tmpl_off = int'(value);
          "tmpl_len":     tmpl_len = int'(value);
          "retire_count": retire_count = int'(value);
          "cycle_limit":  cycle_limit = int'(value);
          "golden":       golden = value;
          default:        ;
        endcase
      end
      $fclose(fd);

      fd = $fopen({directory, name, ".trace"}, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s%s.trace", directory, name));
        return 0;
      end
      // Scanned into plain variables, because Verilator cannot scan into struct members
      while (read_line(
          fd, line
      )) begin
        items = $sscanf(line, "%h %h %h %h %h %s %h %h %h", pc, insn, rd, wen, wdata, kind, addr,
                        data, size);
        if (items != 9) continue;
        entry       = '0;
        entry.pc    = pc;
        entry.insn  = insn;
        entry.rd    = rd;
        entry.wen   = wen;
        entry.wdata = wdata;
        entry.kind  = kind == "L" ? KIND_LOAD : kind == "S" ? KIND_STORE : KIND_NONE;
        entry.addr  = addr;
        entry.data  = data;
        entry.size  = size;
        trace.push_back(entry);
      end
      $fclose(fd);

      // Header and meta must agree
      if (image.size() != length || length == 0 || length % 16 != 0) begin
        tb_error($sformatf("%s: image holds %0d bytes, meta says %0d", name, image.size(), length));
        return 0;
      end
      header_word = word(0);
      if (header_word[7:0] != index[7:0]) begin
        tb_error($sformatf(
                 "%s: header snippet %0d, library index %0d", name, header_word[7:0], index));
        return 0;
      end
      if (header_word[31:16] != entry_off[15:0] || header_word[47:32] != tmpl_off[15:0] ||
          header_word[63:48] != tmpl_len[15:0] || word(
              8
          ) != {10'd0, cycle_limit[21:0], 12'd0, retire_count[19:0]} || word(
              16
          ) != golden) begin
        tb_error($sformatf("%s: header differs from meta", name));
        return 0;
      end
      if (trace.size() != retire_count || trace.size() == 0) begin
        tb_error($sformatf(
                 "%s: trace has %0d lines, retire count %0d", name, trace.size(), retire_count));
        return 0;
      end
      if (trace[0].pc != 64'(TEST_BASE) + 64'(entry_off)) begin
        tb_error($sformatf("%s: trace starts at %h", name, trace[0].pc));
        return 0;
      end
      return 1;
    endfunction

    // CRC and golden signature recomputed by the reference model
    function bit verify();
      cist_tb_misr misr = new();
      logic [31:0] image_crc = cist_ref_pkg::crc32c(image);
      if (image_crc != crc) begin
        tb_error($sformatf("%s: image CRC %h, meta says %h", name, image_crc, crc));
        return 0;
      end
      foreach (trace[i]) begin
        if (trace[i].kind == KIND_STORE) misr.store_entry(trace[i]);
        misr.retire(trace[i].pc, trace[i].rd, trace[i].wen, trace[i].wdata);
      end
      if (misr.signature() != golden) begin
        tb_error($sformatf("%s: trace signature %h, golden %h", name, misr.signature(), golden));
        return 0;
      end
      return 1;
    endfunction

    // The reference model reads the same trace on its own
    function bit verify_with_model(string directory);
      cist_ref_pkg::trace_t model_trace;
      string problem = cist_ref_pkg::read_trace({directory, name, ".trace"}, model_trace);
      if (problem != "") begin
        tb_error($sformatf("%s: %s", name, problem));
        return 0;
      end
      if (cist_ref_pkg::trace_signature(model_trace) != golden) begin
        tb_error($sformatf("%s: reference trace signature differs from golden %h", name, golden));
        return 0;
      end
      return 1;
    endfunction

    // Pads the image with zeros, as a snippet whose code is followed by unused space
    function void pad_to(int unsigned new_length);
      while (image.size() < new_length) image.push_back(8'h00);
      length = new_length;
      crc    = cist_ref_pkg::crc32c(image);
    endfunction

    // Copy under another library index, optionally padded to a longer image
    function cist_tb_snippet clone(int unsigned new_index, int unsigned new_length = 0);
      cist_tb_snippet copy = new();
      copy.name         = $sformatf("%s_%0d", name, new_index);
      copy.index        = new_index;
      copy.image        = image;
      copy.length       = length;
      copy.entry_off    = entry_off;
      copy.tmpl_off     = tmpl_off;
      copy.tmpl_len     = tmpl_len;
      copy.retire_count = retire_count;
      copy.cycle_limit  = cycle_limit;
      copy.golden       = golden;
      copy.trace        = trace;
      copy.image[0]     = new_index[7:0];
      copy.crc          = cist_ref_pkg::crc32c(copy.image);
      if (new_length > length) copy.pad_to(new_length);
      return copy;
    endfunction

    function int unsigned beats();
      return length / 16;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Library as a list of snippets by index
  // --------------------------------------------------------------------------
  class cist_tb_library;
    cist_tb_snippet snippets[int unsigned];

    function bit load(string list_path);
      int             fd;
      string          line;
      string          snippet_name;
      int unsigned    library_index;
      cist_tb_snippet snippet;
      bit             ok = 1;

      fd = $fopen(list_path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open library list %s", list_path));
        return 0;
      end
      while (read_line(
          fd, line
      )) begin
        if ($sscanf(line, "%d %s", library_index, snippet_name) != 2) continue;
        snippet = new();
        if (!snippet.load(
                directory_of(list_path), snippet_name, library_index
            ) || !snippet.verify() || !snippet.verify_with_model(
                directory_of(list_path)
            ))
          ok = 0;
        else snippets[library_index] = snippet;
      end
      $fclose(fd);
      if (snippets.num() == 0) begin
        tb_error($sformatf("library list %s names no snippet", list_path));
        ok = 0;
      end
      return ok;
    endfunction

    function void add(cist_tb_snippet snippet);
      snippets[snippet.index] = snippet;
    endfunction

    // Library index of the n-th snippet in index order
    function int unsigned nth(int unsigned position);
      int unsigned count = 0;
      foreach (snippets[i]) begin
        if (count == position) return i;
        count++;
      end
      return 0;
    endfunction

    function cist_tb_snippet find(int unsigned library_index);
      if (snippets.exists(library_index)) return snippets[library_index];
      return null;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // One library image in DRAM and its fetch history
  // --------------------------------------------------------------------------
  class cist_tb_region;
    logic            [39:0] base;
    int unsigned            length;
    int unsigned            descriptor;
    int                     error_beat      = -1;
    bit                     error_sent;
    int unsigned            next_offset;
    int unsigned            beats_sent;
    int unsigned            fetches;
    int unsigned            good_fetches;
    int unsigned            bursts;
    longint unsigned        first_ar_cycle;
    longint unsigned        first_r_cycle;
    longint unsigned        last_r_cycle;
  endclass

  // Images the DRAM model holds, reachable from the tests by descriptor
  cist_tb_region image_regions[$];

  function automatic cist_tb_region region_of(int unsigned descriptor);
    foreach (image_regions[i])
    if (image_regions[i].descriptor == descriptor) return image_regions[i];
    return null;
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard around the reference model
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned core;
    int unsigned snippet;
    int unsigned epoch;
    cause_e      cause;
    logic [63:0] signature;
    int unsigned retired;
    bit          cycles_known;
    int unsigned cycles;
    int unsigned cycle_limit;
  } run_record_t;

  class cist_tb_scoreboard;
    cist_ref_pkg::cist_ref_model model;
    int unsigned num_cores;
    int unsigned epoch_tag;
    int unsigned epochs_opened;
    run_record_t runs[$];
    int unsigned verdicts_by_cause[4];

    function new(int unsigned cores);
      num_cores = cores;
      model     = new(cores);
    endfunction

    function void system_reset();
      epoch_tag     = 0;
      epochs_opened = 0;
      runs.delete();
      model.system_reset();
    endfunction

    function void manager_reset();
      epoch_tag     = 0;
      epochs_opened = 0;
      model.manager_reset();
    endfunction

    function void open_epoch();
      epoch_tag = (epoch_tag + 1) % 16;
      epochs_opened++;
      model.epoch_open(int'(epoch_tag));
    endfunction

    function void close_epoch(cist_ref_pkg::close_e reason);
      model.epoch_close(reason);
    endfunction

    // One verdict as the ports show it; returns the expected quarantine state
    function bit run_finished(int unsigned core, cist_tb_snippet snippet, prediction_t predicted,
                              logic [63:0] observed);
      run_record_t record;
      record.core         = core;
      record.snippet      = snippet.index;
      record.epoch        = epoch_tag;
      record.cause        = predicted.cause;
      record.signature    = observed;
      record.retired      = predicted.retired;
      record.cycles_known = predicted.cycles_known;
      record.cycles       = predicted.cycles;
      record.cycle_limit  = snippet.cycle_limit;
      runs.push_back(record);
      verdicts_by_cause[predicted.cause]++;
      void'(model.verdict(
          core,
          snippet.index,
          epoch_tag,
          predicted.cause,
          observed,
          predicted.retired,
          predicted.cycles
      ));
      return model.quarantined(core);
    endfunction

    function bit find_run(int unsigned core, int unsigned snippet, int unsigned epoch,
                          cause_e cause, logic [63:0] signature, output run_record_t record);
      foreach (runs[i])
      if (runs[i].core == core && runs[i].snippet == snippet && runs[i].epoch == epoch &&
            runs[i].cause == cause && runs[i].signature == signature) begin
        record = runs[i];
        return 1;
      end
      return 0;
    endfunction
  endclass

  cist_tb_scoreboard sb;

  // --------------------------------------------------------------------------
  // Environment shared by the models
  // --------------------------------------------------------------------------
  cist_tb_library snippet_library;
  int unsigned rst_pulse = 16;

  // Network data patterns: owner core, port and beat address in every word
  function automatic logic [63:0] net_read_data(int unsigned core, bit data_port,
                                                logic [39:0] addr);
    return {8'(core), 7'h2D, data_port, 8'hA5, addr[39:3], 3'b000};
  endfunction

  function automatic logic [63:0] net_write_data(int unsigned core, logic [39:0] addr);
    return {8'(core), 8'h77, 8'h3C, addr[39:3], 3'b000};
  endfunction

  // Beat address of an AXI burst
  function automatic logic [39:0] beat_addr(logic [39:0] start, logic [2:0] size, logic [1:0] burst,
                                            logic [7:0] len, int unsigned beat);
    logic [39:0] bytes = 40'd1 << size;
    logic [39:0] aligned = (start / bytes) * bytes;
    logic [39:0] wrap_bytes;
    logic [39:0] wrap_base;
    case (burst)
      BURST_FIXED: return start;
      BURST_WRAP: begin
        wrap_bytes = bytes * (40'(len) + 40'd1);
        wrap_base  = (start / wrap_bytes) * wrap_bytes;
        return wrap_base + ((aligned - wrap_base + bytes * 40'(beat)) % wrap_bytes);
      end
      default: return beat == 0 ? start : aligned + bytes * 40'(beat);
    endcase
  endfunction

  function automatic logic [39:0] image_addr(int unsigned descriptor);
    return LIB_BASE + 40'(descriptor) * 40'(LIB_STRIDE);
  endfunction

endpackage
