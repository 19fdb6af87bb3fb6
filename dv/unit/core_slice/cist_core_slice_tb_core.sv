// ============================================================================
// cist_core_slice_tb_core.sv : core model with job and snippet traffic
// ============================================================================

module cist_core_slice_tb_core
  import cist_pkg::*;
  import cist_core_slice_tb_pkg::*;
(
    input logic                       clk_i,
    input logic                       sys_rst_ni,
    input logic                       core_rst_ni,
    input logic                       test_boot_i,
    input logic          [ADDR_W-1:0] boot_addr_i,
          cist_axi_if                 core_i,
          cist_axi_if                 core_d,
          cist_retire_if              retire
);

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned traffic_pct = 20;
  int unsigned ready_pct = 80;
  int unsigned retire_pct = 60;
  int unsigned dual_pct = 50;
  int unsigned store_pct = 40;
  int unsigned errant_at = 0;
  bit          early_w = 1'b1;
  int unsigned w_first_pct = 20;

  // ==========================================================================
  // Transactions
  // ==========================================================================

  typedef struct {
    logic [CORE_ID_AXI_W-1:0] id;
    logic [ADDR_W-1:0]        addr;
    int                       len;
    int                       size;
    logic [1:0]               burst;
    bit                       local_port;
    bit                       w_first;
  } burst_t;

  typedef struct {
    logic [63:0]       data;
    logic [7:0]        strb;
    bit                last;
    logic [ADDR_W-1:0] addr;
  } beat_t;

  typedef struct {
    logic [CORE_ID_AXI_W-1:0] id;
    logic [1:0]               resp;
  } bresp_t;

  burst_t                       i_todo          [            $];
  burst_t                       i_owed          [            $];
  int                           i_beat;
  burst_t                       dr_todo         [            $];
  burst_t                       dr_owed         [            $];
  int                           dr_beat;
  burst_t                       aw_todo         [            $];
  beat_t                        w_todo          [            $];
  bresp_t                       b_owed          [            $];

  longint unsigned              now;
  int                           w_credit;
  int unsigned                  aw_taken;
  int unsigned                  w_bursts_taken;

  // ==========================================================================
  // Snippet state
  // ==========================================================================

  bit                           test_mode;
  misr_ref                      ref_model;
  image_t                       run_image;
  logic            [      63:0] scratch         [SCRATCH_WORDS];
  logic            [ADDR_W-1:0] pc;
  int unsigned                  run_cycle;
  bit                           errant_done;
  int unsigned                  local_beats;
  burst_t                       last_store;
  bit                           have_last_store;

  function automatic bit in_scratch(logic [ADDR_W-1:0] addr);
    return (addr >= SCRATCH_BASE) && (addr < SCRATCH_BASE + SCRATCH_BYTES);
  endfunction

  function automatic bit in_image(logic [ADDR_W-1:0] addr);
    return (addr >= TEST_BASE) && (addr < TEST_BASE + ADDR_W'(run_image.hdr.img_len));
  endfunction

  function automatic logic [63:0] local_word(logic [ADDR_W-1:0] addr);
    if (in_scratch(addr)) begin
      return scratch[(addr-SCRATCH_BASE)>>3];
    end
    if (in_image(addr)) begin
      return run_image.word(int'(addr - TEST_BASE));
    end
    return 64'h0;
  endfunction

  function automatic bit scratch_store_owed();
    return (aw_todo.size() > 0) || (w_todo.size() > 0) || (b_owed.size() > 0);
  endfunction

  function automatic bit scratch_read_owed();
    foreach (i_todo[k]) begin
      if (in_scratch(i_todo[k].addr)) return 1'b1;
    end
    foreach (i_owed[k]) begin
      if (in_scratch(i_owed[k].addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Largest INCR length that keeps the burst inside [addr, end)
  function automatic int fit_len(logic [ADDR_W-1:0] addr, int size, int want,
                                 logic [ADDR_W-1:0] limit);
    longint unsigned bytes;
    longint unsigned aligned;
    int n;
    bytes   = 64'd1 << size;
    aligned = (addr / bytes) * bytes;
    n       = want;
    while (n > 0 && aligned + (n + 1) * bytes > limit) begin
      n--;
    end
    return n;
  endfunction

  // ==========================================================================
  // Job traffic
  // ==========================================================================

  function automatic void job_traffic();
    burst_t b;
    int     pick;

    if (($urandom % 100) >= traffic_pct) begin
      return;
    end
    b.id         = CORE_ID_AXI_W'($urandom);
    b.addr       = SYSTEM_BASE + ADDR_W'(64 * ($urandom % (1 << 20)));
    b.len        = $urandom % 8;
    b.size       = 3;
    b.burst      = AXI_BURST_INCR;
    b.local_port = 1'b0;
    b.w_first    = ($urandom % 100) < w_first_pct;
    pick         = $urandom % 3;
    unique case (pick)
      0: if (i_todo.size() + i_owed.size() < 4) i_todo.push_back(b);
      1: if (dr_todo.size() + dr_owed.size() < 4) dr_todo.push_back(b);
      default: begin
        if (b_owed.size() < 4) begin
          bresp_t r;
          b.len  = $urandom % 4;
          r.id   = b.id;
          r.resp = AXI_RESP_OKAY;
          aw_todo.push_back(b);
          b_owed.push_back(r);
          for (int n = 0; n <= b.len; n++) begin
            beat_t w;
            w.data = {$urandom, $urandom};
            w.strb = 8'hFF;
            w.last = (n == b.len);
            w.addr = beat_addr(b.addr, b.len, b.size, b.burst, n);
            w_todo.push_back(w);
          end
        end
      end
    endcase
  endfunction

  // ==========================================================================
  // Snippet program
  // ==========================================================================

  function automatic burst_t pick_burst(logic [ADDR_W-1:0] base, int unsigned span);
    burst_t              b;
    int                  kind;
    logic   [ADDR_W-1:0] limit;

    limit        = base + ADDR_W'(span);
    b.id         = CORE_ID_AXI_W'($urandom);
    b.local_port = 1'b1;
    b.w_first    = 1'b0;
    kind         = $urandom % 8;
    b.size       = (kind < 5) ? 3 : $urandom % 4;
    b.addr       = base + ADDR_W'(($urandom % span) & ~((1 << b.size) - 1));

    // INCR and FIXED bursts may start off their size alignment
    if (kind < 7 && $urandom % 4 == 0) begin
      b.addr = b.addr + ADDR_W'($urandom % (1 << b.size));
    end
    if (kind == 7) begin
      b.burst = AXI_BURST_WRAP;
      b.len   = (1 << ($urandom % 4 + 1)) - 1;
    end else if (kind == 6) begin
      b.burst = AXI_BURST_FIXED;
      b.len   = $urandom % 4;
    end else begin
      b.burst = AXI_BURST_INCR;
      b.len   = fit_len(b.addr, b.size, $urandom % 16, limit);
      if ($urandom % 16 == 0) begin
        b.len = fit_len(b.addr, b.size, 255, limit);
      end
    end
    return b;
  endfunction

  // Instruction fetch: mostly sequential lines from the PC, with jumps
  function automatic void fetch_next();
    burst_t b;
    int     kind;

    if (i_todo.size() + i_owed.size() >= 1) begin
      return;
    end
    kind         = $urandom % 20;
    b.id         = CORE_ID_AXI_W'($urandom);
    b.local_port = 1'b1;
    b.w_first    = 1'b0;
    if (kind < 14) begin
      b.addr  = pc;
      b.size  = 3;
      b.burst = AXI_BURST_INCR;
      b.len   = fit_len(pc, 3, 7, {pc[ADDR_W-1:12], 12'h0} + 40'h1000);
      pc      = {pc[ADDR_W-1:3], 3'b0} + ADDR_W'(8 * (b.len + 1));
      if (!in_image(pc)) begin
        pc = boot_addr_i;
      end
    end else if (kind < 16) begin
      b.addr  = {pc[ADDR_W-1:5], 5'b0} + ADDR_W'(8 * ($urandom % 4));
      b.size  = 3;
      b.burst = AXI_BURST_WRAP;
      b.len   = 3;
    end else if (kind < 17) begin
      b = pick_burst(TEST_BASE, IMAGE_BYTES);
    end else if (kind < 18 && !scratch_store_owed()) begin
      b = pick_burst(SCRATCH_BASE, SCRATCH_BYTES);
    end else if (kind < 19) begin
      b = pick_burst(SYSTEM_BASE + 40'h10_0000, 4096);
    end else begin
      pc = TEST_BASE + ADDR_W'(4 * ($urandom % (run_image.hdr.img_len / 4)));
      return;
    end
    b.local_port = 1'b1;
    i_todo.push_back(b);
  endfunction

  // Data port: one load or store at a time
  function automatic void data_next();
    burst_t b;
    int     kind;

    if (dr_todo.size() + dr_owed.size() + aw_todo.size() + w_todo.size() + b_owed.size() > 0) begin
      return;
    end
    if (($urandom % 100) >= 30) begin
      return;
    end
    if (errant_at != 0 && !errant_done && run_cycle >= errant_at) begin
      errant_done = 1'b1;
      if ($urandom % 2 == 0) begin
        b = pick_burst(TEST_BASE, IMAGE_BYTES);
      end else begin
        b = pick_burst(SYSTEM_BASE + 40'h20_0000, 4096);
      end
      if ($urandom % 2 == 0) begin
        b.len = 0;
      end
      push_store(b, AXI_RESP_DECERR);
      return;
    end

    // Read back what was just stored, after its B
    if (have_last_store && $urandom % 2 == 0) begin
      have_last_store = 1'b0;
      last_store.id   = CORE_ID_AXI_W'($urandom);
      dr_todo.push_back(last_store);
      return;
    end
    kind = $urandom % 100;
    if (kind < store_pct && !scratch_read_owed()) begin
      b = pick_burst(SCRATCH_BASE, SCRATCH_BYTES);
      push_store(b, AXI_RESP_OKAY);
    end else if (kind < 70) begin
      b = pick_burst(SCRATCH_BASE, SCRATCH_BYTES);
      dr_todo.push_back(b);
    end else if (kind < 90) begin
      b = pick_burst(TEST_BASE, IMAGE_BYTES);
      dr_todo.push_back(b);
    end else begin
      b = pick_burst(SYSTEM_BASE + 40'h30_0000, 4096);
      dr_todo.push_back(b);
    end
  endfunction

  function automatic void push_store(burst_t b, logic [1:0] resp);
    bresp_t r;
    aw_todo.push_back(b);
    if (resp == AXI_RESP_OKAY) begin
      last_store      = b;
      have_last_store = 1'b1;
    end
    for (int n = 0; n <= b.len; n++) begin
      beat_t w;
      logic [7:0] lanes;
      w.addr = beat_addr(b.addr, b.len, b.size, b.burst, n);
      lanes  = beat_lanes(w.addr, b.size);
      w.data = {$urandom, $urandom};
      w.strb = ($urandom % 2 == 0) ? lanes : (8'($urandom) & lanes);
      w.last = (n == b.len);
      w_todo.push_back(w);
    end
    r.id   = b.id;
    r.resp = resp;
    b_owed.push_back(r);
  endfunction

  // ==========================================================================
  // Response checks
  // ==========================================================================

  function automatic void check_r(string port, ref burst_t owed[$], ref int beat,
                                  input logic [CORE_ID_AXI_W-1:0] id, input logic [63:0] data,
                                  input logic [1:0] resp, input logic last);
    logic [ADDR_W-1:0] addr;
    logic [      63:0] expect_data;
    logic [       7:0] lanes;

    if (owed.size() == 0) begin
      fail($sformatf("%s: R beat with no read outstanding", port));
      return;
    end
    addr = beat_addr(owed[0].addr, owed[0].len, owed[0].size, owed[0].burst, beat);
    if (owed[0].local_port) begin
      expect_data = local_word(addr);
      local_beats++;
    end else begin
      expect_data = system_word(addr);
    end
    lanes = beat_lanes(addr, owed[0].size);
    for (int i = 0; i < 8; i++) begin
      if (lanes[i] && data[8*i+:8] !== expect_data[8*i+:8]) begin
        fail($sformatf(
             "%s: read of %h beat %0d got %h, expected %h (local %0d)",
             port,
             addr,
             beat,
             data,
             expect_data,
             owed[0].local_port
             ));
        break;
      end
    end
    if (id !== owed[0].id || resp !== AXI_RESP_OKAY || last !== (beat == owed[0].len)) begin
      fail($sformatf(
           "%s: R id %h resp %0d last %0d, expected id %h beat %0d of %0d",
           port,
           id,
           resp,
           last,
           owed[0].id,
           beat,
           owed[0].len
           ));
    end
    if (beat == owed[0].len) begin
      void'(owed.pop_front());
      beat = 0;
    end else begin
      beat++;
    end
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  task automatic drop_all();
    i_todo.delete();
    i_owed.delete();
    dr_todo.delete();
    dr_owed.delete();
    aw_todo.delete();
    w_todo.delete();
    b_owed.delete();
    i_beat         = 0;
    dr_beat        = 0;
    w_credit       = 0;
    aw_taken       = 0;
    w_bursts_taken = 0;
  endtask

  initial begin
    test_mode   = 1'b0;
    errant_done = 1'b0;
    local_beats = 0;
    now         = 0;
  end

  always @(posedge clk_i) begin
    bit w_taken;
    bit store_event;
    bit errant_event;

    now++;
    if (!sys_rst_ni) begin
      drop_all();
      test_mode = 1'b0;
    end else if (!core_rst_ni) begin
      // Traffic at the network must be finished before the core is reset
      if (!test_mode && (i_owed.size() + dr_owed.size() > 0
                         || b_owed.size() > aw_todo.size())) begin
        fail("core reset with network traffic outstanding");
      end
      drop_all();
      test_mode = 1'b0;
    end else begin
      // Run start
      if (test_boot_i && !test_mode) begin
        test_mode = 1'b1;
        have_last_store = 1'b0;
        run_cycle = 0;
        errant_done = 1'b0;
        run_image = images[run_buf];
        ref_model = new(run_image.hdr.retire_count, run_image.hdr.cycle_limit);
        current_ref = ref_model;
        for (int i = 0; i < SCRATCH_WORDS; i++) begin
          scratch[i] = run_image.scratch_init(i);
        end
        pc = boot_addr_i;
        drop_all();
      end

      // Handshakes seen at this edge
      if (core_i.ar_valid && core_i.ar_ready) begin
        i_owed.push_back(i_todo.pop_front());
      end
      if (core_i.r_valid && core_i.r_ready) begin
        check_r("I", i_owed, i_beat, core_i.r_id, core_i.r_data, core_i.r_resp, core_i.r_last);
      end
      if (core_d.ar_valid && core_d.ar_ready) begin
        dr_owed.push_back(dr_todo.pop_front());
      end
      if (core_d.r_valid && core_d.r_ready) begin
        check_r("D", dr_owed, dr_beat, core_d.r_id, core_d.r_data, core_d.r_resp, core_d.r_last);
      end
      if (core_d.aw_valid && core_d.aw_ready) begin
        void'(aw_todo.pop_front());
        w_credit++;
        aw_taken++;
      end
      w_taken      = core_d.w_valid && core_d.w_ready;
      store_event  = 1'b0;
      errant_event = 1'b0;
      if (w_taken) begin
        beat_t w;
        w = w_todo.pop_front();
        if (w.last) begin
          w_credit--;
          w_bursts_taken++;
        end
        if (test_mode) begin
          if (in_scratch(w.addr)) begin
            store_event = 1'b1;
            for (int i = 0; i < 8; i++) begin
              if (w.strb[i]) begin
                scratch[(w.addr-SCRATCH_BASE)>>3][8*i+:8] = w.data[8*i+:8];
              end
            end
          end else begin
            errant_event = 1'b1;
          end
        end
        if (test_mode) begin
          ref_model.cycle(retire.valid, retire.pc, retire.rd, retire.wen, retire.data, store_event,
                          errant_event, w.addr, w.data, w.strb, now);
        end
      end else if (test_mode) begin
        ref_model.cycle(retire.valid, retire.pc, retire.rd, retire.wen, retire.data, 1'b0, 1'b0, '0,
                        '0, '0, now);
      end
      if (core_d.b_valid && core_d.b_ready) begin
        if (b_owed.size() == 0) begin
          fail("B with no write outstanding");
        end else begin
          bresp_t r;
          r = b_owed.pop_front();
          if (core_d.b_id !== r.id || core_d.b_resp !== r.resp) begin
            fail($sformatf(
                 "B id %h resp %0d, expected id %h resp %0d",
                 core_d.b_id,
                 core_d.b_resp,
                 r.id,
                 r.resp
                 ));
          end
        end
      end

      // New work
      if (test_mode) begin
        run_cycle++;
        fetch_next();
        data_next();
      end else begin
        job_traffic();
      end
    end

    // ------------------------------------------------------------------------
    // Drive
    // ------------------------------------------------------------------------

    if (!sys_rst_ni || !core_rst_ni) begin
      core_i.ar_id    <= '0;
      core_i.ar_addr  <= '0;
      core_i.ar_len   <= '0;
      core_i.ar_size  <= '0;
      core_i.ar_burst <= '0;
      core_d.ar_id    <= '0;
      core_d.ar_addr  <= '0;
      core_d.ar_len   <= '0;
      core_d.ar_size  <= '0;
      core_d.ar_burst <= '0;
      core_d.aw_id    <= '0;
      core_d.aw_addr  <= '0;
      core_d.aw_len   <= '0;
      core_d.aw_size  <= '0;
      core_d.aw_burst <= '0;
      core_d.w_data   <= '0;
      core_d.w_strb   <= '0;
      core_d.w_last   <= 1'b0;
      retire.pc       <= '0;
      retire.rd       <= '0;
      retire.wen      <= '0;
      retire.data     <= '0;
      core_i.ar_valid <= 1'b0;
      core_i.r_ready  <= 1'b0;
      core_d.ar_valid <= 1'b0;
      core_d.r_ready  <= 1'b0;
      core_d.aw_valid <= 1'b0;
      core_d.w_valid  <= 1'b0;
      core_d.b_ready  <= 1'b0;
      retire.valid    <= '0;
    end else begin
      core_i.ar_valid <= (i_todo.size() > 0);
      if (i_todo.size() > 0) begin
        core_i.ar_id    <= i_todo[0].id;
        core_i.ar_addr  <= i_todo[0].addr;
        core_i.ar_len   <= 8'(i_todo[0].len);
        core_i.ar_size  <= 3'(i_todo[0].size);
        core_i.ar_burst <= i_todo[0].burst;
      end
      core_i.r_ready  <= ($urandom % 100) < ready_pct;

      core_d.ar_valid <= (dr_todo.size() > 0);
      if (dr_todo.size() > 0) begin
        core_d.ar_id    <= dr_todo[0].id;
        core_d.ar_addr  <= dr_todo[0].addr;
        core_d.ar_len   <= 8'(dr_todo[0].len);
        core_d.ar_size  <= 3'(dr_todo[0].size);
        core_d.ar_burst <= dr_todo[0].burst;
      end
      core_d.r_ready <= ($urandom % 100) < ready_pct;

      // A W-first burst shows its AW only after all of its data was taken
      core_d.aw_valid <= (aw_todo.size() > 0) && (!aw_todo[0].w_first || w_bursts_taken > aw_taken);
      if (aw_todo.size() > 0) begin
        core_d.aw_id    <= aw_todo[0].id;
        core_d.aw_addr  <= aw_todo[0].addr;
        core_d.aw_len   <= 8'(aw_todo[0].len);
        core_d.aw_size  <= 3'(aw_todo[0].size);
        core_d.aw_burst <= aw_todo[0].burst;
      end

      // W may run ahead of its AW in job traffic
      if (core_d.w_valid && !core_d.w_ready) begin
        // Held until taken
      end else if (w_todo.size() > 0 && (early_w || w_credit > 0) && ($urandom % 100) < 80) begin
        core_d.w_valid <= 1'b1;
        core_d.w_data  <= w_todo[0].data;
        core_d.w_strb  <= w_todo[0].strb;
        core_d.w_last  <= w_todo[0].last;
      end else begin
        core_d.w_valid <= 1'b0;
      end
      core_d.b_ready <= ($urandom % 100) < ready_pct;

      if (test_mode) begin
        logic [1:0] valid;
        valid[0] = ($urandom % 100) < retire_pct;
        valid[1] = valid[0] ? (($urandom % 100) < dual_pct) : ($urandom % 50 == 0);
        retire.valid <= valid;
        for (int lane = 0; lane < 2; lane++) begin
          retire.pc[lane]   <= TEST_BASE + 64'({$urandom} & 32'hFFC);
          retire.rd[lane]   <= 5'($urandom);
          retire.wen[lane]  <= 1'($urandom);
          retire.data[lane] <= {$urandom, $urandom};
        end
      end else begin
        retire.valid <= '0;
      end
    end
  end

  // Payload fields the model never varies
  assign core_i.ar_lock  = 1'b0;
  assign core_i.ar_cache = 4'h2;
  assign core_i.ar_prot  = 3'h4;
  assign core_d.ar_lock  = 1'b0;
  assign core_d.ar_cache = 4'h2;
  assign core_d.ar_prot  = 3'h0;
  assign core_d.aw_lock  = 1'b0;
  assign core_d.aw_cache = 4'h2;
  assign core_d.aw_prot  = 3'h0;

endmodule
