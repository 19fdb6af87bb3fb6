// ============================================================================
// cist_tb_core.sv : core model replaying traces and issuing job traffic
// ============================================================================

module cist_tb_core
  import cist_tb_pkg::*;
#(
    parameter int unsigned CORE = 0
) (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic mgr_rst_ni,

    input  logic              rst_ni,
    input  logic              test_boot_i,
    input  logic [39:0]       boot_addr_i,
    output logic [ 1:0]       ret_valid_o,
    output logic [ 1:0][63:0] ret_pc_o,
    output logic [ 1:0][ 4:0] ret_rd_o,
    output logic [ 1:0]       ret_wen_o,
    output logic [ 1:0][63:0] ret_data_o,

    input  logic claim_req_i,
    input  logic claim_gnt_i,
    input  logic job_req_i,
    input  logic eligible_i,
    input  logic job_active_i,
    output logic last_retire_o,
    output logic under_test_o,

    cist_tb_axi_if ibus,
    cist_tb_axi_if dbus
);

  localparam int unsigned RETIRE_DEPTH = 8;

  typedef enum int {
    MODE_OFF,
    MODE_PASS,
    MODE_TEST
  } mode_e;

  typedef enum int {
    TEST_PROBE,
    TEST_PROBE_WAIT,
    TEST_EXEC,
    TEST_MEM,
    TEST_DONE
  } test_state_e;

  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    int unsigned beat;
  } burst_t;

  cist_tb_core_cfg        cfg = core_cfg(CORE);
  cist_tb_rng             rng;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  mode_e                  mode;
  test_state_e            test_state;
  cist_tb_snippet         snippet;
  prediction_t            predicted;
  int unsigned            index;
  int unsigned            retired;
  int unsigned            store_count;
  bit                     branch_fired;
  trace_entry_t           retire_queue         [$];
  cist_tb_misr            driven = new();
  bit                     fault_this_run;

  // Instruction line buffer and fetch
  logic            [39:0] line_base;
  logic            [ 3:0] line_ok;
  logic            [63:0] line_word            [4];
  bit                     fetch_busy;
  bit                     fetch_probe;
  burst_t                 fetch;
  logic            [63:0] probe_word;

  // Data access of the run
  trace_entry_t           mem_entry;
  logic            [31:0] mem_insn;
  logic            [39:0] mem_addr;
  bit                     mem_errant;

  // Job traffic
  burst_t                 i_reads              [$];
  burst_t                 d_reads              [$];
  logic            [ 3:0] b_ids                [$];
  bit                     w_active;
  burst_t                 w_burst;
  bit                     kick_waiting;

  // Run monitor
  logic                   rst_q;
  logic                   gnt_q;
  logic                   req_q;
  logic                   job_q;
  bit                     claim_open;
  bit                     booted;
  bit                     aborted;
  bit                     quarantine_expected;

  // --------------------------------------------------------------------------
  // Faults on the retire stream
  // --------------------------------------------------------------------------
  function automatic trace_entry_t apply_fault(trace_entry_t entry, ref bit fired);
    trace_entry_t result = entry;
    if (fault_this_run) begin
      if (cfg.fault.kind == FAULT_STUCK && result.wen)
        result.wdata[cfg.fault.bit_index] = cfg.fault.bit_value;
      if (cfg.fault.kind == FAULT_BRANCH && fired) result.pc = result.pc + cfg.fault.pc_skew;
    end
    return result;
  endfunction

  function automatic void advance_branch_fault(int unsigned position, ref bit fired);
    if (fault_this_run && cfg.fault.kind == FAULT_BRANCH && !fired && position >= cfg.fault.after &&
        position + 1 < snippet.trace.size() &&
        snippet.trace[position+1].pc != snippet.trace[position].pc + 64'd4)
      fired = 1'b1;
  endfunction

  function automatic bit errant_here(trace_entry_t entry, int unsigned stores_before);
    return fault_this_run && cfg.fault.kind == FAULT_ERRANT && entry.kind == KIND_STORE &&
           stores_before == cfg.fault.store_index;
  endfunction

  // Expected outcome from the trace and the fault alone
  function automatic prediction_t predict();
    prediction_t  result;
    cist_tb_misr  misr = new();
    bit           fired = 1'b0;
    int unsigned  stores = 0;
    trace_entry_t entry;

    result = '0;
    for (int unsigned i = 0; i < snippet.trace.size(); i++) begin
      entry = snippet.trace[i];
      if (entry.kind == KIND_STORE) begin
        if (errant_here(entry, stores)) begin
          result.cause     = CAUSE_ERRANT;
          result.signature = misr.signature();
          result.retired   = i;
          return result;
        end
        misr.store_entry(entry);
        stores++;
      end
      if (fault_this_run && cfg.fault.kind == FAULT_HANG && i == cfg.fault.after) begin
        result.cause        = CAUSE_HANG;
        result.signature    = misr.signature();
        result.retired      = i;
        result.cycles_known = 1'b1;
        result.cycles       = snippet.cycle_limit;
        return result;
      end
      entry = apply_fault(entry, fired);
      misr.retire(entry.pc, entry.rd, entry.wen, entry.wdata);
      advance_branch_fault(i, fired);
    end
    result.signature = misr.signature();
    result.cause     = result.signature == snippet.golden ? CAUSE_PASS : CAUSE_MISMATCH;
    result.retired   = snippet.trace.size();
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic bit line_has(logic [63:0] pc);
    return pc[39:5] == line_base[39:5] && line_ok[pc[4:3]];
  endfunction

  function automatic logic [31:0] line_insn(logic [63:0] pc);
    logic [63:0] word = line_word[pc[4:3]];
    return pc[2] ? word[63:32] : word[31:0];
  endfunction

  function automatic burst_t random_burst(bit data_port);
    burst_t burst;
    int     pick = rng.below(10);
    burst.id   = 4'(rng.next());
    burst.size = 3'd3;
    burst.beat = 0;
    burst.addr = NET_BASE + 40'(CORE << 20) + (40'(data_port) << 19) + 40'(rng.below(32768) * 8);
    if (pick < 6) begin
      burst.burst = BURST_INCR;
      burst.len   = 8'(rng.below(8));
      burst.addr  = burst.addr & ~40'hFF;
    end else if (pick < 9) begin
      burst.burst = BURST_WRAP;
      burst.len   = 8'((2 << rng.below(4)) - 1);
    end else begin
      burst.burst = BURST_FIXED;
      burst.len   = 8'(rng.below(4));
    end
    return burst;
  endfunction

  function automatic void start_fetch(logic [63:0] pc, bit probe);
    int pick = rng.below(10);
    fetch.id   = 4'(rng.next());
    fetch.size = 3'd3;
    fetch.beat = 0;
    if (probe || pick < 2) begin
      fetch.addr  = {pc[39:3], 3'b000};
      fetch.len   = 8'd0;
      fetch.burst = pick == 0 ? BURST_FIXED : BURST_INCR;
    end else if (pick < 6) begin
      fetch.addr  = {pc[39:5], 5'b00000};
      fetch.len   = 8'd3;
      fetch.burst = BURST_INCR;
    end else begin
      fetch.addr  = {pc[39:3], 3'b000};
      fetch.len   = 8'd3;
      fetch.burst = BURST_WRAP;
    end
    if (!probe && pc[39:5] != line_base[39:5]) begin
      line_base = {pc[39:5], 5'b00000};
      line_ok   = '0;
    end
    fetch_busy  = 1'b1;
    fetch_probe = probe;
    ibus.ar_id    <= fetch.id;
    ibus.ar_addr  <= fetch.addr;
    ibus.ar_len   <= fetch.len;
    ibus.ar_size  <= fetch.size;
    ibus.ar_burst <= fetch.burst;
    ibus.ar_valid <= 1'b1;
    cfg.fetches++;
  endfunction

  function automatic void present_ar(ref burst_t burst, input bit data_port);
    if (data_port) begin
      dbus.ar_id    <= burst.id;
      dbus.ar_addr  <= burst.addr;
      dbus.ar_len   <= burst.len;
      dbus.ar_size  <= burst.size;
      dbus.ar_burst <= burst.burst;
      dbus.ar_valid <= 1'b1;
    end else begin
      ibus.ar_id    <= burst.id;
      ibus.ar_addr  <= burst.addr;
      ibus.ar_len   <= burst.len;
      ibus.ar_size  <= burst.size;
      ibus.ar_burst <= burst.burst;
      ibus.ar_valid <= 1'b1;
    end
  endfunction

  function automatic void present_aw(burst_t burst);
    dbus.aw_id    <= burst.id;
    dbus.aw_addr  <= burst.addr;
    dbus.aw_len   <= burst.len;
    dbus.aw_size  <= burst.size;
    dbus.aw_burst <= burst.burst;
    dbus.aw_valid <= 1'b1;
  endfunction

  function automatic void idle_bus();
    ibus.ar_valid <= 1'b0;
    ibus.r_ready  <= 1'b0;
    dbus.ar_valid <= 1'b0;
    dbus.r_ready  <= 1'b0;
    dbus.aw_valid <= 1'b0;
    dbus.w_valid  <= 1'b0;
    dbus.b_ready  <= 1'b0;
    ret_valid_o   <= '0;
    last_retire_o <= 1'b0;
  endfunction

  function automatic void clear_state();
    i_reads.delete();
    d_reads.delete();
    b_ids.delete();
    retire_queue.delete();
    w_active     = 1'b0;
    kick_waiting = 1'b0;
    fetch_busy   = 1'b0;
    line_ok      = '0;
    line_base    = '1;
    test_state   = TEST_PROBE;
  endfunction

  initial begin
    ibus.ar_lock  = 1'b0;
    ibus.ar_cache = 4'h0;
    ibus.ar_prot  = 3'h0;
    dbus.ar_lock  = 1'b0;
    dbus.ar_cache = 4'h0;
    dbus.ar_prot  = 3'h0;
    dbus.aw_lock  = 1'b0;
    dbus.aw_cache = 4'h0;
    dbus.aw_prot  = 3'h0;
    ibus.ar_valid = 1'b0;
    dbus.ar_valid = 1'b0;
    dbus.aw_valid = 1'b0;
    dbus.w_valid  = 1'b0;
    ibus.r_ready  = 1'b0;
    dbus.r_ready  = 1'b0;
    dbus.b_ready  = 1'b0;
    ret_valid_o   = '0;
    last_retire_o = 1'b0;
    mode          = MODE_OFF;
    clear_state();
  end

  assign under_test_o = mode == MODE_TEST;

  // --------------------------------------------------------------------------
  // Run monitor: ownership, boot and verdict bookkeeping
  // --------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      rst_q <= 1'b1;
      gnt_q <= 1'b0;
      req_q <= 1'b0;
      claim_open = 1'b0;
      booted     = 1'b0;
      aborted    = 1'b0;
    end else begin
      if (claim_gnt_i && !gnt_q) begin
        if (cfg.outstanding > 0) cfg.busy_at_grant++;
        claim_open = 1'b1;
        booted     = 1'b0;
        aborted    = 1'b0;
      end
      // An abort before the run has ended drops its verdict. Once the core is
      // back in reset after its boot the claim is in END, and the verdict stands.
      if (claim_open && !aborted && claim_req_i && claim_gnt_i && (job_req_i || !mgr_rst_ni))
        aborted = !(booted && !rst_ni);

      // The block touches a core only while it owns it
      if (rst_q && !rst_ni && !claim_gnt_i && eligible_i)
        tb_error($sformatf("core %0d: reset asserted without a grant", CORE));
      if (!rst_q && rst_ni && test_boot_i) begin
        tb_check(claim_gnt_i, $sformatf("core %0d: booted into a test without a grant", CORE));
        tb_check(!booted, $sformatf("core %0d: booted twice in one claim", CORE));
        booted = 1'b1;
      end

      // Request falling closes the claim
      if (req_q && !claim_req_i && claim_open) begin
        if (booted && !aborted) begin
          cfg.verdicts++;
          quarantine_expected = report_run();
          tb_check(eligible_i == !quarantine_expected, $sformatf(
                   "core %0d: eligible %0d when request fell, quarantine expected %0d",
                   CORE,
                   eligible_i,
                   quarantine_expected
                   ));
        end else if (booted) begin
          cfg.aborted_runs++;
        end
        claim_open = 1'b0;
      end

      rst_q <= rst_ni;
      gnt_q <= claim_gnt_i;
      req_q <= claim_req_i;
    end
  end

  function automatic bit report_run();
    if (snippet == null) begin
      tb_error($sformatf("core %0d: run ended before its image was identified", CORE));
      return 0;
    end
    if ((predicted.cause == CAUSE_PASS || predicted.cause == CAUSE_MISMATCH) &&
        driven.signature() != predicted.signature)
      tb_error($sformatf(
               "core %0d: %s ran with signature %h, trace and fault give %h",
               CORE,
               snippet.name,
               driven.signature(),
               predicted.signature
               ));
    return sb.run_finished(CORE, snippet, predicted, driven.signature());
  endfunction

  // --------------------------------------------------------------------------
  // Core process
  // --------------------------------------------------------------------------
  always @(posedge clk_i) begin
    bit lanes_driven;

    if (rng == null) rng = new(base_seed ^ (64'hC0AE + 64'(CORE)));
    if (!sys_rst_ni || !rst_ni) begin
      idle_bus();
      clear_state();
      mode = MODE_OFF;
      job_q <= 1'b0;
      if (cycle == cfg.kick_cycle) kick();
    end else begin
      if (mode == MODE_OFF) begin
        if (test_boot_i) begin
          mode    = MODE_TEST;
          snippet = null;
          cfg.boots++;
          fault_this_run = cfg.fault.active();
          if (fault_this_run && cfg.fault.runs_left > 0) cfg.fault.runs_left--;
          retired      = 0;
          index        = 0;
          store_count  = 0;
          branch_fired = 1'b0;
          driven.reset();
        end else begin
          mode = MODE_PASS;
        end
      end

      ibus.r_ready <= rng.chance(cfg.ready_percent);
      dbus.r_ready <= rng.chance(cfg.ready_percent);
      dbus.b_ready <= rng.chance(cfg.ready_percent);

      if (mode == MODE_TEST) begin
        lanes_driven = retire_step();
        test_step(lanes_driven);
      end else begin
        junk_retire();
        pass_step();
      end
      job_q <= job_active_i;
    end
    cfg.outstanding = i_reads.size() + d_reads.size() + b_ids.size();
  end

  // --------------------------------------------------------------------------
  // Retire lanes
  // --------------------------------------------------------------------------
  function automatic void junk_retire();
    ret_valid_o   <= rng.chance(cfg.junk_percent) ? 2'b11 : 2'b00;
    ret_pc_o      <= {rng.next(), rng.next()};
    ret_rd_o      <= 10'(rng.next());
    ret_wen_o     <= 2'(rng.next());
    ret_data_o    <= {rng.next(), rng.next()};
    last_retire_o <= 1'b0;
  endfunction

  function automatic bit retire_step();
    int unsigned        count = 0;
    logic         [1:0] valid = '0;
    trace_entry_t       lane;
    bit                 last = 1'b0;

    // Invalid lanes carry noise
    ret_pc_o   <= {rng.next(), rng.next()};
    ret_rd_o   <= 10'(rng.next());
    ret_wen_o  <= 2'(rng.next());
    ret_data_o <= {rng.next(), rng.next()};

    if (retire_queue.size() > 0 && !rng.chance(cfg.stall_percent))
      count = retire_queue.size() > 1 && rng.chance(cfg.dual_percent) ? 2 : 1;
    if (fault_this_run && cfg.fault.kind == FAULT_HANG) begin
      if (retired >= cfg.fault.after) count = 0;
      else if (retired + count > cfg.fault.after) count = cfg.fault.after - retired;
    end

    for (int unsigned lane_index = 0; lane_index < count; lane_index++) begin
      lane = retire_queue.pop_front();
      valid[lane_index] = 1'b1;
      ret_pc_o[lane_index]   <= lane.pc;
      ret_rd_o[lane_index]   <= lane.rd;
      ret_wen_o[lane_index]  <= lane.wen;
      ret_data_o[lane_index] <= lane.wdata;
      driven.retire(lane.pc, lane.rd, lane.wen, lane.wdata);
      retired++;
      if (snippet != null && retired == snippet.trace.size()) last = 1'b1;
    end

    // A lone lane 1 and a lane 1 beside the last counted retire must both be ignored
    if (count == 0 && rng.chance(2)) valid = 2'b10;
    if (last && count == 1 && rng.chance(30)) valid[1] = 1'b1;

    ret_valid_o   <= valid;
    last_retire_o <= last && cfg.abort_last_retire;
    if (last && cfg.abort_last_retire) begin
      cfg.abort_last_retire = 1'b0;
      cfg.last_retire_aborts++;
      cfg.last_retire_snippet = snippet.index;
    end
    return count > 0;
  endfunction

  // --------------------------------------------------------------------------
  // Test replay
  // --------------------------------------------------------------------------
  function automatic void fetch_step();
    logic [39:0] addr;

    if (ibus.ar_valid && ibus.ar_ready) ibus.ar_valid <= 1'b0;
    if (!(ibus.r_valid && ibus.r_ready)) return;

    if (!fetch_busy) begin
      tb_error($sformatf("core %0d: instruction R beat with no fetch outstanding", CORE));
      return;
    end
    addr = beat_addr(fetch.addr, fetch.size, fetch.burst, fetch.len, fetch.beat);
    tb_check(
        ibus.r_id == fetch.id && ibus.r_resp == RESP_OKAY &&
             ibus.r_last == (fetch.beat == int'(fetch.len)),
        $sformatf(
        "core %0d: fetch beat %0d of %h has id %h resp %0d last %0d",
        CORE,
        fetch.beat,
        fetch.addr,
        ibus.r_id,
        ibus.r_resp,
        ibus.r_last
        ));
    if (fetch_probe) probe_word = ibus.r_data;
    else if (addr[39:5] == line_base[39:5]) begin
      line_word[addr[4:3]] = ibus.r_data;
      line_ok[addr[4:3]]   = 1'b1;
    end
    if (fetch.beat == int'(fetch.len)) fetch_busy = 1'b0;
    fetch.beat++;
  endfunction

  function automatic void test_step(bit lanes_driven);
    trace_entry_t entry;
    logic [31:0] insn;
    logic [63:0] header;

    fetch_step();
    mem_step();

    case (test_state)
      TEST_PROBE: begin
        // Identifies the image by its header, which real cores never read
        start_fetch({24'h0, boot_addr_i[39:12], 12'h000}, 1'b1);
        test_state = TEST_PROBE_WAIT;
      end

      TEST_PROBE_WAIT: begin
        if (!fetch_busy) begin
          header  = probe_word;
          snippet = snippet_library.find(int'(header[7:0]));
          if (snippet == null) begin
            tb_error($sformatf("core %0d: booted into unknown snippet %0d", CORE, header[7:0]));
            test_state = TEST_DONE;
          end else begin
            tb_check(boot_addr_i == TEST_BASE + 40'(snippet.entry_off), $sformatf(
                     "core %0d: boot address %h for %s", CORE, boot_addr_i, snippet.name));
            predicted  = predict();
            test_state = TEST_EXEC;
          end
        end
      end

      TEST_EXEC: begin
        for (int step = 0; step < 2; step++) begin
          if (index >= snippet.trace.size()) begin
            test_state = TEST_DONE;
            break;
          end
          entry = snippet.trace[index];
          if (!line_has(entry.pc)) begin
            if (!fetch_busy) start_fetch(entry.pc, 1'b0);
            break;
          end
          if (retire_queue.size() >= RETIRE_DEPTH) break;
          insn = line_insn(entry.pc);

          if (entry.kind != KIND_NONE) begin
            // Memory accesses wait until everything before them has retired
            if (retire_queue.size() > 0 || lanes_driven || step > 0) break;
            start_access(entry, insn);
            break;
          end

          retire_queue.push_back(finish_entry(entry, insn, entry.wdata));
        end
      end

      default: ;
    endcase
  endfunction

  // Builds the retired form of one instruction from what the bus delivered
  function automatic trace_entry_t finish_entry(trace_entry_t entry, logic [31:0] insn,
                                                logic [63:0] wdata);
    trace_entry_t result = entry;
    result.wdata = wdata;
    // A different code word changes the reported PC, which is always folded
    if (insn != entry.insn) begin
      cfg.code_errors++;
      tb_error($sformatf(
               "core %0d: %s pc %h fetched %h, trace has %h",
               CORE,
               snippet.name,
               entry.pc,
               insn,
               entry.insn
               ));
      result.pc = result.pc ^ {32'h0, insn ^ entry.insn};
    end
    result = apply_fault(result, branch_fired);
    advance_branch_fault(index, branch_fired);
    index++;
    return result;
  endfunction

  function automatic void start_access(trace_entry_t entry, logic [31:0] insn);
    burst_t       burst;
    logic   [2:0] shift;
    logic   [7:0] strobe;

    mem_entry   = entry;
    mem_insn    = insn;
    mem_addr    = entry.addr;
    mem_errant  = 1'b0;
    burst.id    = 4'(rng.next());
    burst.len   = 8'd0;
    burst.burst = BURST_INCR;
    burst.beat  = 0;
    burst.size  = entry.size == 8 ? 3'd3 : entry.size == 4 ? 3'd2 : entry.size == 2 ? 3'd1 : 3'd0;

    if (entry.kind == KIND_STORE) begin
      if (errant_here(entry, store_count)) begin
        mem_errant = 1'b1;
        mem_addr   = ERRANT_ADDR + 40'(entry.addr[2:0]);
      end
      store_count++;
      burst.addr = mem_addr;
      shift      = mem_addr[2:0];
      strobe     = 8'((16'(1) << entry.size) - 1) << shift;
      present_aw(burst);
      dbus.w_data  <= entry.data << (8 * shift);
      dbus.w_strb  <= strobe;
      dbus.w_last  <= 1'b1;
      dbus.w_valid <= 1'b1;
      b_ids.push_back(burst.id);
    end else begin
      burst.addr = mem_addr;
      d_reads.push_back(burst);
      present_ar(burst, 1'b1);
    end
    test_state = TEST_MEM;
  endfunction

  function automatic void mem_step();
    logic [63:0] value;
    logic [63:0] mask;
    logic [63:0] wdata;
    logic [ 2:0] shift;

    if (dbus.ar_valid && dbus.ar_ready) dbus.ar_valid <= 1'b0;
    if (dbus.aw_valid && dbus.aw_ready) dbus.aw_valid <= 1'b0;
    if (dbus.w_valid && dbus.w_ready) begin
      dbus.w_valid <= 1'b0;
      if (!mem_errant) driven.store(mem_addr, dbus.w_data, dbus.w_strb);
    end

    if (dbus.r_valid && dbus.r_ready) begin
      if (test_state != TEST_MEM || mem_entry.kind != KIND_LOAD || d_reads.size() == 0) begin
        tb_error($sformatf("core %0d: data R beat with no load outstanding", CORE));
      end else begin
        tb_check(dbus.r_id == d_reads[0].id && dbus.r_resp == RESP_OKAY && dbus.r_last, $sformatf(
                 "core %0d: load of %h answered id %h resp %0d last %0d",
                 CORE,
                 mem_addr,
                 dbus.r_id,
                 dbus.r_resp,
                 dbus.r_last
                 ));
        void'(d_reads.pop_front());
        shift = mem_addr[2:0];
        mask  = mem_entry.size == 8 ? 64'hFFFF_FFFF_FFFF_FFFF :
                (64'd1 << (8 * mem_entry.size)) - 64'd1;
        value = (dbus.r_data >> (8 * shift)) & mask;
        if (value != (mem_entry.data & mask)) begin
          cfg.load_errors++;
          tb_error($sformatf(
                   "core %0d: %s load of %h returned %h, trace has %h",
                   CORE,
                   snippet.name,
                   mem_addr,
                   value,
                   mem_entry.data & mask
                   ));
        end
        // Loads with funct3[2] clear sign-extend
        wdata = value;
        if (!mem_insn[14] && mem_entry.size < 8 && value[8*mem_entry.size-1]) wdata = value | ~mask;
        if (!mem_entry.wen) wdata = mem_entry.wdata;
        retire_queue.push_back(finish_entry(mem_entry, mem_insn, wdata));
        test_state = TEST_EXEC;
      end
    end

    if (dbus.b_valid && dbus.b_ready) begin
      if (test_state != TEST_MEM || mem_entry.kind != KIND_STORE || b_ids.size() == 0) begin
        tb_error($sformatf("core %0d: B with no store outstanding", CORE));
      end else begin
        tb_check(
            dbus.b_id == b_ids[0] && dbus.b_resp == (mem_errant ? RESP_DECERR : RESP_OKAY),
            $sformatf(
            "core %0d: store to %h answered id %h resp %0d", CORE, mem_addr, dbus.b_id, dbus.b_resp
            ));
        void'(b_ids.pop_front());
        retire_queue.push_back(finish_entry(mem_entry, mem_insn, mem_entry.wdata));
        test_state = TEST_EXEC;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Job traffic in pass-through
  // --------------------------------------------------------------------------
  function automatic bit want_request();
    if (job_active_i) return rng.chance(cfg.traffic_percent);
    if (job_q && !job_active_i) return rng.chance(cfg.tail_percent);
    if (claim_gnt_i) return rng.chance(cfg.late_percent);
    return rng.chance(cfg.idle_percent);
  endfunction

  // One data read presented in a chosen cycle, also from reset, for first-cycle tests
  function automatic void kick();
    burst_t burst = random_burst(1'b1);
    d_reads.push_back(burst);
    present_ar(burst, 1'b1);
    kick_waiting = 1'b1;
    cfg.job_reads++;
  endfunction

  function automatic void pass_step();
    burst_t        burst;
    logic   [39:0] addr;

    // Instruction port reads
    if (ibus.ar_valid && ibus.ar_ready) ibus.ar_valid <= 1'b0;
    if (ibus.r_valid && ibus.r_ready) check_read(i_reads, 1'b0);
    if (!(ibus.ar_valid && !ibus.ar_ready) && i_reads.size() < cfg.max_reads && want_request()) begin
      burst = random_burst(1'b0);
      i_reads.push_back(burst);
      present_ar(burst, 1'b0);
      cfg.job_reads++;
    end

    // Data port reads
    if (dbus.ar_valid && dbus.ar_ready) begin
      dbus.ar_valid <= 1'b0;
      if (kick_waiting) cfg.kick_taken_cycle = cycle;
      kick_waiting = 1'b0;
    end
    if (dbus.r_valid && dbus.r_ready) check_read(d_reads, 1'b1);
    if (!(dbus.ar_valid && !dbus.ar_ready)) begin
      if (cycle == cfg.kick_cycle) begin
        kick();
      end else if (d_reads.size() < cfg.max_reads && want_request()) begin
        burst = random_burst(1'b1);
        d_reads.push_back(burst);
        present_ar(burst, 1'b1);
        cfg.job_reads++;
      end
    end

    // Data port writes, W after its AW
    if (dbus.aw_valid && dbus.aw_ready) begin
      dbus.aw_valid <= 1'b0;
      w_active = 1'b1;
    end
    if (dbus.w_valid && dbus.w_ready) begin
      dbus.w_valid <= 1'b0;
      if (w_burst.beat == int'(w_burst.len)) w_active = 1'b0;
      w_burst.beat++;
    end
    if (w_active && !(dbus.w_valid && !dbus.w_ready)) begin
      addr = beat_addr(w_burst.addr, w_burst.size, w_burst.burst, w_burst.len, w_burst.beat);
      dbus.w_data  <= net_write_data(CORE, addr);
      dbus.w_strb  <= 8'hFF;
      dbus.w_last  <= w_burst.beat == int'(w_burst.len);
      dbus.w_valid <= 1'b1;
    end
    if (dbus.b_valid && dbus.b_ready) begin
      if (b_ids.size() == 0) begin
        tb_error($sformatf("core %0d: job B with no write outstanding", CORE));
      end else begin
        tb_check(dbus.b_id == b_ids[0] && dbus.b_resp == RESP_OKAY, $sformatf(
                 "core %0d: job write answered id %h resp %0d, expected id %h",
                 CORE,
                 dbus.b_id,
                 dbus.b_resp,
                 b_ids[0]
                 ));
        void'(b_ids.pop_front());
      end
    end
    if (!w_active && !dbus.aw_valid && b_ids.size() < cfg.max_writes && want_request()) begin
      burst   = random_burst(1'b1);
      w_burst = burst;
      b_ids.push_back(burst.id);
      present_aw(burst);
      cfg.job_writes++;
    end
  endfunction

  function automatic void check_read(ref burst_t reads[$], input bit data_port);
    logic [39:0] addr;
    if (reads.size() == 0) begin
      tb_error($sformatf(
               "core %0d: job R beat on the %s port with no read outstanding",
               CORE,
               data_port ? "data" : "instruction"
               ));
      return;
    end
    addr = beat_addr(reads[0].addr, reads[0].size, reads[0].burst, reads[0].len, reads[0].beat);
    tb_check(data_port ? dbus.r_id == reads[0].id : ibus.r_id == reads[0].id, $sformatf(
             "core %0d: job R id differs", CORE));
    if (data_port)
      tb_check(dbus.r_data == net_read_data(CORE, 1'b1, addr
               ) && dbus.r_resp == RESP_OKAY &&
                   dbus.r_last == (reads[0].beat == int'(reads[0].len)),
               $sformatf(
               "core %0d: job data R beat %0d of %h wrong (%h)",
               CORE,
               reads[0].beat,
               reads[0].addr,
               dbus.r_data
               ));
    else
      tb_check(ibus.r_data == net_read_data(CORE, 1'b0, addr
               ) && ibus.r_resp == RESP_OKAY &&
                   ibus.r_last == (reads[0].beat == int'(reads[0].len)),
               $sformatf(
               "core %0d: job instruction R beat %0d of %h wrong (%h)",
               CORE,
               reads[0].beat,
               reads[0].addr,
               ibus.r_data
               ));
    if (reads[0].beat == int'(reads[0].len)) void'(reads.pop_front());
    else reads[0].beat++;
  endfunction

endmodule
