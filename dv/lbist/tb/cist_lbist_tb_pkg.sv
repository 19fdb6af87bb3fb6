// ============================================================================
// cist_lbist_tb_pkg.sv : testbench classes of the logic BIST subsystem
// ============================================================================

package cist_lbist_tb_pkg;
  import cist_lbist_ref_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CMD = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_MODE = 12'h010;
  localparam logic [11:0] REG_CHAIN_LEN = 12'h014;
  localparam logic [11:0] REG_PATTERN_COUNT = 12'h018;
  localparam logic [11:0] REG_SHIFT_DIV = 12'h01C;
  localparam logic [11:0] REG_SETTLE = 12'h020;
  localparam logic [11:0] REG_RESET_WIDTH = 12'h024;
  localparam logic [11:0] REG_CAPTURE = 12'h028;
  localparam logic [11:0] REG_INIT_BEATS = 12'h02C;
  localparam logic [11:0] REG_TEST_POINT = 12'h030;
  localparam logic [11:0] REG_SNAP_CFG = 12'h034;
  localparam logic [11:0] REG_SNAP_POP = 12'h038;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h03C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h040;
  localparam logic [11:0] REG_SNAP_LO = 12'h048;
  localparam logic [11:0] REG_SNAP_HI = 12'h04C;
  localparam logic [11:0] REG_SIG_LO = 12'h050;
  localparam logic [11:0] REG_SIG_HI = 12'h054;
  localparam logic [11:0] REG_PRPG_SEED_LO = 12'h060;
  localparam logic [11:0] REG_PRPG_SEED_HI = 12'h064;
  localparam logic [11:0] REG_MISR_SEED_LO = 12'h068;
  localparam logic [11:0] REG_MISR_SEED_HI = 12'h06C;
  localparam logic [11:0] REG_GOLDEN_LO = 12'h070;
  localparam logic [11:0] REG_GOLDEN_HI = 12'h074;
  localparam logic [11:0] REG_CHAIN_MASK = 12'h080;

  localparam logic [31:0] ID_VALUE = 32'h4C42_4953;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;

  localparam logic [31:0] CMD_START = 32'h1;
  localparam logic [31:0] CMD_ABORT = 32'h2;

  // STATUS fields
  localparam int ST_BUSY = 0;
  localparam int ST_DONE = 4;
  localparam int ST_PASS = 5;
  localparam int ST_FAIL = 6;
  localparam int ST_ABORTED = 7;
  localparam int ST_REVOKED = 8;
  localparam int ST_PART_FREE = 9;
  localparam int ST_FLUSHING = 10;
  localparam int ST_SNAP_OVF = 20;

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_REQUEST = 1;
  localparam int PHASE_SETUP = 2;
  localparam int PHASE_LOAD = 3;
  localparam int PHASE_CAPTURE = 4;
  localparam int PHASE_UNLOAD = 5;
  localparam int PHASE_FINISH = 6;

  localparam int ERROR_LIMIT = 30;
  localparam int RELEASE_BOUND = 48;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int unsigned errors;
  int unsigned checks;
  string test_name = "unnamed";

  function automatic void tb_error(string message);
    errors++;
    $display("ERROR %0d @%0t: %s", errors, $realtime, message);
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
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s", test_name);
      $fatal(1);
    end
  endfunction

  // ==========================================================================
  // Pseudo-random numbers
  // ==========================================================================
  // xorshift64* so that both simulators draw the same numbers for one seed
  class cist_lbist_tb_rng;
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
      if (limit == 0) return 0;
      return int'(next() >> 33) % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Port trace
  // ==========================================================================
  // One record per rising edge: the values sampled at the edge and the
  // partition clock pulses that coincide with it.
  typedef struct {
    longint      edge_index;
    bit          sys_rst_n;
    bit          rst_n;
    bit          req;
    bit          gnt;
    bit          iso;
    bit          part_rst_n;
    bit          tpe;
    bit          scan_en;
    bit          irq;
    domain_vec_t clk_en;
    domain_vec_t pulses;
  } cycle_t;

  class cist_lbist_tb_trace;
    cycle_t cycles[$];
    longint first = -1;

    function void clear();
      cycles.delete();
      first = -1;
    endfunction

    function void record(cycle_t cycle);
      if (first < 0) first = cycle.edge_index;
      cycles.push_back(cycle);
    endfunction

    function bit has(longint edge_index);
      return first >= 0 && edge_index >= first && edge_index - first < cycles.size();
    endfunction

    function cycle_t at(longint edge_index);
      cycle_t blank;
      if (!has(edge_index)) begin
        tb_error($sformatf("trace holds no record of edge %0d", edge_index));
        blank = '{default: 0};
        return blank;
      end
      return cycles[edge_index-first];
    endfunction

    function longint last_edge();
      return first + cycles.size() - 1;
    endfunction

    // First edge from 'from' at which request and grant are both sampled high
    function longint find_grant(longint from);
      for (longint e = (from > first ? from : first); e <= last_edge(); e++)
      if (cycles[e-first].req && cycles[e-first].gnt) return e;
      return -1;
    endfunction

    function longint find_request_low(longint from);
      for (longint e = (from > first ? from : first); e <= last_edge(); e++)
      if (!cycles[e-first].req) return e;
      return -1;
    endfunction
  endclass

  // ==========================================================================
  // System model settings and findings
  // ==========================================================================
  class cist_lbist_tb_sys_cfg;
    int unsigned grant_delay_min        = 1;
    int unsigned grant_delay_max        = 6;
    int unsigned drop_delay_min         = 0;
    int unsigned drop_delay_max         = 4;
    int unsigned clk_en_percent         = 60;
    int          revoke_after           = -1;
    longint      revoke_edge            = -1;
    bit          hold_grant             = 1'b0;
    bit          grant_as_req_falls     = 1'b0;
    int unsigned violations;
    longint      grant_edges       [$];
    longint      revoke_edges      [$];
    string       findings          [$];

    function void violation(string message);
      violations++;
      findings.push_back(message);
      tb_error($sformatf("system model: %s", message));
    endfunction
  endclass

  // ==========================================================================
  // APB host
  // ==========================================================================
  class cist_lbist_tb_apb;
    virtual cist_lbist_tb_if vif;
    realtime                 period;
    int unsigned             timeout     = 100;
    longint                  last_edge;
    int unsigned             last_waits;
    bit                      last_error;
    bit                      allow_waits = 1'b0;

    function new(virtual cist_lbist_tb_if vif, realtime period);
      this.vif    = vif;
      this.period = period;
    endfunction

    // Setup phase from the next falling edge; returns once psel is low again
    task access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                 output logic [31:0] rdata, output bit error);
      bit ready;
      @(negedge vif.clk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = write ? wdata : 32'h0;
      vif.pstrb   = write ? strb : 4'h0;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      last_waits  = 0;
      forever begin
        #(period / 4);
        ready = vif.pready;
        rdata = vif.prdata;
        error = vif.pslverr;
        last_edge = vif.edge_count + 1;
        @(posedge vif.clk);
        if (ready === 1'b1) break;
        last_waits++;
        if (last_waits > timeout) begin
          tb_error($sformatf("APB access to %h saw no PREADY", addr));
          break;
        end
        @(negedge vif.clk);
      end
      if (!allow_waits)
        tb_check(last_waits == 0, $sformatf(
                 "APB access to %h took %0d wait states", addr, last_waits));
      @(negedge vif.clk);
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      last_error  = error;
    endtask

    task write(logic [11:0] addr, logic [31:0] data, bit expect_error = 1'b0,
               logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      bit          error;
      access (1'b1, addr, data, strb, rdata, error);
      tb_check(error === expect_error, $sformatf(
               "write %h to %h: PSLVERR %b, expected %b", data, addr, error, expect_error));
    endtask

    task read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 1'b0);
      bit error;
      access (1'b0, addr, 32'h0, 4'h0, data, error);
      tb_check(error === expect_error, $sformatf(
               "read of %h: PSLVERR %b, expected %b", addr, error, expect_error));
    endtask

    task expect_read(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, string what);
      logic [31:0] data;
      read(addr, data);
      tb_check((data & mask) === (value & mask), $sformatf(
               "%s read %h, expected %h (mask %h)", what, data, value, mask));
    endtask

    task read64(logic [11:0] addr, output logic [63:0] data);
      logic [31:0] low, high;
      read(addr, low);
      read(addr + 12'h4, high);
      data = {high, low};
    endtask

    task write64(logic [11:0] addr, logic [63:0] data);
      write(addr, data[31:0]);
      write(addr + 12'h4, data[63:32]);
    endtask
  endclass

  // ==========================================================================
  // Tester
  // ==========================================================================
  `include "cist_lbist_tb_tester.svh"

  // ==========================================================================
  // Run configuration
  // ==========================================================================
  class cist_lbist_tb_run_cfg extends cist_lbist_ref_cfg;
    int max_len = 4095;

    function new(int num_chains, int num_channels, int num_domains, int snap_depth,
                 int chain_len_w);
      super.new(num_chains, num_channels, num_domains, snap_depth);
      max_len = (1 << chain_len_w) - 1;
    endfunction

    // Lengths up to L, with chain 1 and a random few shorter
    function void vary_lengths(cist_lbist_tb_rng rng, int shorter_percent = 30);
      foreach (lengths[c]) begin
        lengths[c] = chain_len;
        if (chain_len > 1 && (c == 1 || rng.chance(shorter_percent)))
          lengths[c] = rng.range(1, chain_len - 1);
      end
    endfunction

    function cist_lbist_tb_run_cfg copy();
      cist_lbist_tb_run_cfg other;
      other               = new(num_chains, num_channels, num_domains, snap_depth, 1);
      other.max_len       = max_len;
      other.mode          = mode;
      other.chain_len     = chain_len;
      other.patterns      = patterns;
      other.shift_div     = shift_div;
      other.settle        = settle;
      other.reset_width   = reset_width;
      other.train         = train;
      other.domains       = domains;
      other.init_beats    = init_beats;
      other.test_point    = test_point;
      other.snap_en       = snap_en;
      other.snap_interval = snap_interval;
      other.prpg_seed     = prpg_seed;
      other.misr_seed     = misr_seed;
      other.golden        = golden;
      other.chain_mask    = chain_mask;
      other.lengths       = lengths;
      other.faults        = faults;
      return other;
    endfunction

    function void uniform_lengths();
      foreach (lengths[c]) lengths[c] = chain_len;
    endfunction

    function void add_fault(int chain, int position, fault_e kind);
      faults.push_back('{chain: chain, position: position, kind: kind});
    endfunction

    function logic [31:0] capture_word();
      logic [31:0] word;
      word       = '0;
      word[1:0]  = 2'(train - 1);
      word[15:8] = 8'(domains);
      return word;
    endfunction

    function string describe();
      return $sformatf(
          "L %0d P %0d D %0d S %0d W %0d N %0d domains %b tp %0d snap %0d/%0d",
          chain_len,
          patterns,
          divider(),
          settle,
          reset_width,
          train,
          domains[MAX_DOMAINS-1:0],
          test_point,
          snap_en,
          snap_interval
      );
    endfunction
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================
  typedef enum int {
    CUT_ABORT,
    CUT_REVOKE,
    CUT_RESET
  } cut_e;

  typedef enum int {
    CUT_WAIT,
    CUT_GRANT,
    CUT_AFTER
  } cut_when_e;

  class cist_lbist_tb_env #(
      int NUM_CHANNELS = 8
  );
    int                                                            num_chains;
    int                                                            num_domains;
    int                                                            snap_depth;
    int                                                            chain_len_w;
    realtime                                                       period;
    virtual cist_lbist_tb_if                                       vif;
    virtual cist_lbist_tb_stream_if #(.NUM_CHANNELS(NUM_CHANNELS)) stream_vif;
    cist_lbist_tb_apb                                              apb;
    cist_lbist_tb_tester #(.NUM_CHANNELS(NUM_CHANNELS))            tester;
    cist_lbist_tb_trace                                            trace;
    cist_lbist_cells                                               partition;
    cist_lbist_tb_sys_cfg                                          system;
    cist_lbist_tb_rng                                              rng;
    longint                                                        start_edge;
    longint                                                        grant_edge;
    longint                                                        release_worst;

    function new(virtual cist_lbist_tb_if vif,
                 virtual cist_lbist_tb_stream_if #(.NUM_CHANNELS(NUM_CHANNELS)) stream_vif,
                 cist_lbist_tb_trace trace, cist_lbist_cells partition,
                 cist_lbist_tb_sys_cfg system, int num_chains, int num_domains, int snap_depth,
                 int chain_len_w, realtime period);
      this.vif         = vif;
      this.stream_vif  = stream_vif;
      this.trace       = trace;
      this.partition   = partition;
      this.system      = system;
      this.num_chains  = num_chains;
      this.num_domains = num_domains;
      this.snap_depth  = snap_depth;
      this.chain_len_w = chain_len_w;
      this.period      = period;
      apb              = new(vif, period);
      tester           = new(stream_vif);
      rng              = new(1);
      release_worst    = 0;
    endfunction

    function cist_lbist_tb_run_cfg new_cfg();
      cist_lbist_tb_run_cfg cfg;
      cfg = new(num_chains, NUM_CHANNELS, num_domains, snap_depth, chain_len_w);
      return cfg;
    endfunction

    function longint now_edge();
      return vif.edge_count;
    endfunction

    // ------------------------------------------------------------------------
    // Clock and resets
    // ------------------------------------------------------------------------
    task cycles(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    task wait_edge(longint edge_index);
      while (vif.edge_count < edge_index) @(negedge vif.clk);
    endtask

    task power_on(int width = 6);
      @(negedge vif.clk);
      vif.sys_rst_n = 1'b0;
      vif.rst_n     = 1'b0;
      cycles(width);
      vif.sys_rst_n = 1'b1;
      vif.rst_n     = 1'b1;
      cycles(2);
    endtask

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    task program_registers(cist_lbist_tb_run_cfg cfg);
      apb.write(REG_MODE, 32'(cfg.mode));
      apb.write(REG_CHAIN_LEN, 32'(cfg.chain_len));
      apb.write(REG_PATTERN_COUNT, 32'(cfg.patterns));
      apb.write(REG_SHIFT_DIV, 32'(cfg.shift_div));
      apb.write(REG_SETTLE, 32'(cfg.settle));
      apb.write(REG_RESET_WIDTH, 32'(cfg.reset_width));
      apb.write(REG_CAPTURE, cfg.capture_word());
      apb.write(REG_INIT_BEATS, 32'(cfg.init_beats));
      apb.write(REG_TEST_POINT, 32'(cfg.test_point));
      apb.write(REG_SNAP_CFG, {23'h0, cfg.snap_en, 4'h0, 4'(cfg.snap_interval)});
      apb.write64(REG_PRPG_SEED_LO, cfg.prpg_seed);
      apb.write64(REG_MISR_SEED_LO, cfg.misr_seed);
      apb.write64(REG_GOLDEN_LO, cfg.golden);
      for (int w = 0; w < (num_chains + 31) / 32; w++)
        apb.write(REG_CHAIN_MASK + 12'(4 * w), cfg.chain_mask[32*w+:32]);
    endtask

    // Partition lengths and faults follow the run settings
    function void build_partition(cist_lbist_tb_run_cfg cfg);
      cfg.apply_faults(partition);
      partition.scramble(rng.next());
    endfunction

    task start(bit expect_error = 1'b0);
      trace_on();
      apb.write(REG_CMD, CMD_START, expect_error);
      start_edge = apb.last_edge;
    endtask

    task abort();
      apb.write(REG_CMD, CMD_ABORT);
    endtask

    function void trace_on();
      trace.clear();
    endfunction

    // Polls STATUS until BUSY is low, returns the last value
    task wait_idle(output logic [31:0] status, input int limit_cycles = 200000);
      longint deadline;
      deadline = vif.edge_count + limit_cycles;
      do begin
        cycles(4);
        apb.read(REG_STATUS, status);
        if (vif.edge_count > deadline) begin
          tb_error($sformatf("still busy after %0d cycles, STATUS %h", limit_cycles, status));
          break;
        end
      end while (status[ST_BUSY] !== 1'b0);
    endtask

    task wait_phase(int phase, int limit_cycles = 200000);
      logic   [31:0] status;
      longint        deadline;
      deadline = vif.edge_count + limit_cycles;
      do begin
        apb.read(REG_STATUS, status);
        if (vif.edge_count > deadline) begin
          tb_error($sformatf("phase %0d not seen, STATUS %h", phase, status));
          break;
        end
      end while (status[3:1] !== 3'(phase));
    endtask

    // ------------------------------------------------------------------------
    // Trace checks
    // ------------------------------------------------------------------------
    function void expect_at(longint edge_index, string what, bit seen, bit expected);
      tb_check(seen === expected, $sformatf(
               "%s sampled %b at edge %0d (grant +%0d), expected %b",
               what,
               seen,
               edge_index,
               edge_index - grant_edge,
               expected
               ));
    endfunction

    // Pulses, scan enable, isolation and test points of a whole LBIST run
    // against the model; returns the edge of the last shift pulse
    function longint check_run_timing(cist_lbist_tb_run_cfg cfg, longint until_edge = -1);
      pulse_t pulses[$];
      longint g, a_end, e;
      int     index;
      cycle_t cycle;

      g          = trace.find_grant(start_edge + 1);
      grant_edge = g;
      if (g < 0) begin
        tb_error("no grant in the trace");
        return -1;
      end

      // Request, isolation, test points and scan enable after START
      if (!trace.at(start_edge + 1).gnt) begin
        expect_at(start_edge + 2, "part_req_o", trace.at(start_edge + 2).req, 1'b0);
        expect_at(start_edge + 3, "part_req_o", trace.at(start_edge + 3).req, 1'b1);
      end
      expect_at(g, "part_iso_o", trace.at(g).iso, 1'b0);
      expect_at(g + 1, "part_iso_o", trace.at(g + 1).iso, 1'b1);
      expect_at(g + 1, "test_point_en_o", trace.at(g + 1).tpe, 1'b0);
      expect_at(g + 2, "test_point_en_o", trace.at(g + 2).tpe, cfg.test_point);
      expect_at(g + 2, "scan_en_o", trace.at(g + 2).scan_en, 1'b0);
      expect_at(g + 3, "scan_en_o", trace.at(g + 3).scan_en, 1'b1);

      // Every pulse from the edge after grant to the last shift pulse
      cfg.pulse_schedule(pulses);
      a_end = g + cfg.last_shift_offset();
      if (until_edge >= 0 && until_edge < a_end) begin
        a_end = until_edge;
        while (pulses.size() > 0 && pulses[$].offset > until_edge - g) void'(pulses.pop_back());
      end
      index = 0;
      for (e = g + 1; e <= a_end && e <= trace.last_edge(); e++) begin
        cycle = trace.at(e);
        if (cycle.pulses == 0) begin
          if (index < pulses.size() && pulses[index].offset == e - g)
            tb_error(
                $sformatf(
                "missing %s pulse at grant +%0d", pulses[index].shift ? "shift" : "capture", e - g
                ));
          else continue;
          index++;
          continue;
        end
        if (index >= pulses.size() || pulses[index].offset != e - g) begin
          tb_error($sformatf(
                   "unexpected pulse %b at grant +%0d (scan_en %b), next expected at +%0d",
                   cycle.pulses[MAX_DOMAINS-1:0],
                   e - g,
                   cycle.scan_en,
                   index < pulses.size() ? pulses[index].offset : -1
                   ));
          continue;
        end
        tb_check(cycle.pulses == pulses[index].domains && cycle.scan_en == pulses[index].shift,
                 $sformatf(
                 "pulse at grant +%0d: domains %b scan_en %b, expected %b %b",
                 e - g,
                 cycle.pulses[MAX_DOMAINS-1:0],
                 cycle.scan_en,
                 pulses[index].domains[MAX_DOMAINS-1:0],
                 pulses[index].shift
                 ));
        index++;
      end
      tb_check(index == pulses.size(), $sformatf(
               "%0d of %0d pulses seen by grant +%0d", index, pulses.size(), a_end - g));
      return a_end;
    endfunction

    // Release from t0; returns the edge at which the partition is handed back
    function longint check_release(longint t0, bit pulsed, int settle, int reset_width,
                                   string cause);
      longint      e;
      cycle_t      cycle;
      domain_vec_t all;
      all = domain_vec_t'((1 << num_domains) - 1);
      if (!trace.has(t0 + 1)) begin
        tb_error($sformatf("%s: trace ends before the release", cause));
        return -1;
      end
      expect_at(t0 + 1, {cause, ": scan_en_o"}, trace.at(t0 + 1).scan_en, 1'b0);
      expect_at(t0 + 1, {cause, ": test_point_en_o"}, trace.at(t0 + 1).tpe, 1'b0);

      if (!pulsed) begin
        expect_at(t0 + 1, {cause, ": part_req_o"}, trace.at(t0 + 1).req, 1'b0);
        for (e = t0 + 1; trace.has(e + 1); e++) begin
          tb_check(trace.at(e).pulses == 0 || !trace.at(e).iso, $sformatf(
                   "%s: pulse at edge %0d after t0 %0d", cause, e, t0));
          tb_check(trace.at(e).part_rst_n, $sformatf("%s: partition reset at edge %0d", cause, e));
          if (!trace.at(e).gnt) break;
        end
        if (trace.at(e).iso || trace.at(e).gnt) begin
          if (trace.has(e + 1))
            expect_at(e + 1, {cause, ": part_iso_o after grant low"}, trace.at(e + 1).iso, 1'b0);
        end
        return e;
      end

      for (e = t0 + 1; e <= t0 + settle; e++)
      tb_check(trace.has(e) && trace.at(e).pulses == 0, $sformatf(
               "%s: pulse at t0 + %0d inside the settle time", cause, e - t0));
      expect_at(t0 + settle, {cause, ": part_rst_no"}, trace.at(t0 + settle).part_rst_n, 1'b1);
      expect_at(t0 + settle + 1, {cause, ": part_rst_no"}, trace.at(t0 + settle + 1).part_rst_n,
                1'b0);
      expect_at(t0 + settle + reset_width, {cause, ": part_req_o"}, trace.at(
                t0 + settle + reset_width).req, 1'b1);
      expect_at(t0 + settle + reset_width + 1, {cause, ": part_req_o"}, trace.at(
                t0 + settle + reset_width + 1).req, 1'b0);

      // Reset held and gates free until grant is sampled low
      for (e = t0 + settle + 1; trace.has(e + 1); e++) begin
        cycle = trace.at(e);
        tb_check(cycle.pulses == all, $sformatf(
                 "%s: release clock missing at t0 + %0d (%b)",
                 cause,
                 e - t0,
                 cycle.pulses[MAX_DOMAINS-1:0]
                 ));
        if (e > t0 + settle + reset_width && !trace.at(e).gnt) break;
        expect_at(e + 1, {cause, ": part_rst_no in reset"}, trace.at(e + 1).part_rst_n, 1'b0);
        expect_at(e + 1, {cause, ": part_iso_o in reset"}, trace.at(e + 1).iso, 1'b1);
      end
      if (trace.has(e + 1)) begin
        expect_at(e + 1, {cause, ": part_rst_no at hand-back"}, trace.at(e + 1).part_rst_n, 1'b1);
        expect_at(e + 1, {cause, ": part_iso_o at hand-back"}, trace.at(e + 1).iso, 1'b0);
      end
      return e;
    endfunction

    // Cycles from a release cause sampled at 'cause_edge' to request low
    function longint release_time(longint cause_edge);
      longint low;
      low = trace.find_request_low(cause_edge);
      if (low < 0) begin
        tb_error("request never fell");
        return 9999;
      end
      // Request low first sampled at 'low', so it fell at low - 1
      return (low - 1) - cause_edge;
    endfunction

    function void note_release(longint cycles_taken, string what);
      tb_check(cycles_taken <= RELEASE_BOUND, $sformatf(
               "%s: request fell %0d cycles after the cause", what, cycles_taken));
      if (cycles_taken > release_worst) release_worst = cycles_taken;
    endfunction

    // ------------------------------------------------------------------------
    // LBIST run against the model
    // ------------------------------------------------------------------------
    task check_signature(cist_lbist_ref_lbist model, string what, output logic [63:0] signature);
      apb.read64(REG_SIG_LO, signature);
      if (model.signature_known())
        tb_check(signature === model.misr, $sformatf(
                 "%s: signature %h, model %h", what, signature, model.misr));
    endtask

    task check_snapshots(cist_lbist_ref_lbist model, string what);
      logic [63:0] snapshot;
      logic [31:0] status;
      apb.read(REG_STATUS, status);
      tb_check(status[19:16] == 4'(model.snapshots.size()) && status[ST_SNAP_OVF] == model.snap_ovf,
               $sformatf(
               "%s: SNAP_COUNT %0d OVF %b, model %0d %b",
               what,
               status[19:16],
               status[ST_SNAP_OVF],
               model.snapshots.size(),
               model.snap_ovf
               ));
      foreach (model.snapshots[i]) begin
        apb.read64(REG_SNAP_LO, snapshot);
        tb_check(snapshot === model.snapshots[i], $sformatf(
                 "%s: snapshot %0d %h, model %h", what, i, snapshot, model.snapshots[i]));
        apb.write(REG_SNAP_POP, 32'h1);
      end
      apb.read64(REG_SNAP_LO, snapshot);
      tb_check(snapshot === 64'h0, $sformatf("%s: empty FIFO reads %h", what, snapshot));
      apb.read(REG_STATUS, status);
      tb_check(status[19:16] == 0, $sformatf("%s: SNAP_COUNT %0d after popping", what, status[19:16]
               ));
    endtask

    // Programs, runs and checks one LBIST run; golden is the model's
    // signature unless 'golden_from' is given
    task run_lbist(cist_lbist_tb_run_cfg cfg, string what, output cist_lbist_ref_lbist model,
                   input bit check_timing = 1'b1, input cist_lbist_tb_run_cfg golden_from = null);
      cist_lbist_ref_lbist golden_model;
      logic [31:0] status;
      logic [63:0] signature;
      string verdict;
      longint a_end, back;

      golden_model = new(golden_from == null ? cfg : golden_from);
      golden_model.run();
      cfg.golden = golden_model.misr;
      model      = new(cfg);
      model.run();

      build_partition(cfg);
      program_registers(cfg);
      apb.write(REG_IRQ_ENABLE, 32'h1);
      start();
      wait_idle(status);

      expect_status(status, model.final_status(), what);
      if (check_timing) begin
        a_end = check_run_timing(cfg);
        if (a_end >= 0) begin
          expect_at(a_end + 2, "irq_o", trace.at(a_end + 2).irq, 1'b0);
          expect_at(a_end + 3, "irq_o", trace.at(a_end + 3).irq, 1'b1);
          back = check_release(a_end, 1'b1, cfg.settle, cfg.reset_width, {what, " end of run"});
        end
      end
      check_signature(model, what, signature);
      apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
      apb.write(REG_IRQ_STATUS, 32'h1);
      apb.expect_read(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, {what, ": IRQ_STATUS cleared"});
      if (cfg.snap_en) check_snapshots(model, what);
      if (!model.signature_known()) verdict = "model value unknown";
      else if (signature === model.misr) verdict = "matches the model";
      else verdict = $sformatf("differs from the model %h", model.misr);
      $display("%s: %s grant at edge %0d, signature %h %s, STATUS.PASS %b FAIL %b", what,
               cfg.describe(), grant_edge, signature, verdict, status[ST_PASS], status[ST_FAIL]);
    endtask

    // ------------------------------------------------------------------------
    // Runs cut short by an abort, a revoke or rst_ni
    // ------------------------------------------------------------------------
    // 'at' is the release start t0 as an offset from the grant edge g.
    // CUT_WAIT places t0 before grant and CUT_GRANT on the grant edge, where
    // g = START edge + 4 + the system's fixed grant delay.
    task interrupt_run(cist_lbist_tb_run_cfg cfg, cut_e cut, cut_when_e when, longint at,
                       string what, output longint release_cycles);
      logic        [31:0] status;
      longint             g;
      longint             t0;
      longint             cause_edge;
      longint             back;
      bit                 pulsed;
      int                 reset_cycles;
      int unsigned        delay;

      release_cycles = -1;
      build_partition(cfg);
      program_registers(cfg);
      apb.write(REG_IRQ_ENABLE, 32'h1);
      delay = (when == CUT_WAIT) ? 40 : 5;
      system.grant_delay_min = delay;
      system.grant_delay_max = delay;
      system.revoke_after    = (cut == CUT_REVOKE) ? int'(at - 1) : -1;
      start();

      // Release start
      g = start_edge + 4 + delay;
      case (when)
        CUT_WAIT:  t0 = start_edge + 8;
        CUT_GRANT: t0 = g;
        default:   t0 = g + at;
      endcase
      case (cut)
        CUT_ABORT: begin
          wait_edge(t0 - 4);
          apb.write(REG_CMD, CMD_ABORT);
          tb_check(apb.last_edge == t0 - 1, $sformatf(
                   "%s: abort completed at edge %0d, planned %0d", what, apb.last_edge, t0 - 1));
          cause_edge = apb.last_edge;
        end
        CUT_RESET: begin
          wait_edge(t0 - 1);
          vif.rst_n = 1'b0;
          reset_cycles = 1 + rng.below(6);
          cycles(reset_cycles);
          vif.rst_n  = 1'b1;
          cause_edge = t0;
        end
        default: begin
          wait_edge(g + at + 2);
          cause_edge = t0;
        end
      endcase

      // Back to idle: the registers are lost after rst_ni
      do begin
        cycles(4);
        apb.read(REG_STATUS, status);
      end while (status[ST_BUSY] !== 1'b0 && vif.edge_count < t0 + 400);

      if (when != CUT_WAIT) begin
        tb_check(trace.find_grant(start_edge + 1) == g, $sformatf(
                 "%s: grant at edge %0d, planned %0d", what, trace.find_grant(start_edge + 1), g));
      end
      if (cut == CUT_REVOKE)
        tb_check(system.revoke_edges.size() > 0 && system.revoke_edges[$] == t0, $sformatf(
                 "%s: revoke not at the planned edge %0d", what, t0));
      grant_edge = g;

      pulsed = 1'b0;
      if (when == CUT_AFTER)
        for (longint e = g + 1; e <= t0; e++) if (trace.at(e).pulses != 0) pulsed = 1'b1;
      if (when == CUT_AFTER && t0 > g + 3) void'(check_run_timing(cfg, t0));
      if (when == CUT_GRANT)
        expect_at(g + 1, {what, ": part_iso_o after an abort at grant"}, trace.at(g + 1).iso, 1'b0);
      back = check_release(t0, pulsed, cfg.settle, cfg.reset_width, what);

      release_cycles = release_time(cause_edge);
      note_release(release_cycles, what);
      tb_check(release_cycles == (pulsed ? cfg.settle + cfg.reset_width : 0) + (cut == CUT_ABORT),
               $sformatf(
               "%s: request fell %0d cycles after the cause, %s",
               what,
               release_cycles,
               pulsed ? "after a pulse" : "before any pulse"
               ));

      case (cut)
        CUT_ABORT:
        expect_status(status, (32'h1 << ST_ABORTED) | (32'h1 << ST_PART_FREE), {what, " (abort)"});
        CUT_REVOKE:
        expect_status(status, (32'h1 << ST_REVOKED) | (32'h1 << ST_PART_FREE), {what, " (revoke)"});
        default: expect_status(status, 32'h1 << ST_PART_FREE, {what, " (rst_ni)"});
      endcase
      if (cut != CUT_RESET) begin
        apb.expect_read(REG_IRQ_STATUS, 32'h1, '1, {what, ": IRQ_STATUS"});
        apb.write(REG_IRQ_STATUS, 32'h1);
      end else begin
        apb.expect_read(REG_IRQ_STATUS, 32'h0, '1, {what, ": IRQ_STATUS after rst_ni"});
        apb.expect_read(REG_SETTLE, 32'h2, '1, {what, ": SETTLE after rst_ni"});
      end
      system.revoke_after = -1;
      $display("%s: t0 at grant + %0d, %s, request low %0d cycles after the cause", what, t0 - g,
               pulsed ? "after a pulse" : "before any pulse", release_cycles);
    endtask

    function void expect_status(logic [31:0] status, logic [31:0] expected, string what);
      tb_check(status === expected, $sformatf("%s: STATUS %h, expected %h", what, status, expected
               ));
    endfunction
  endclass

endpackage
