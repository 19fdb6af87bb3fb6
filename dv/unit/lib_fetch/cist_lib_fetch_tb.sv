// ============================================================================
// cist_lib_fetch_tb.sv : library fetch unit testbench
// ============================================================================

module cist_lib_fetch_tb;
  import cist_pkg::*;
  import cist_lib_fetch_tb_pkg::*;

  localparam int NUM_RANDOM = 60;
  localparam int FETCH_TIMEOUT = 40000;
  localparam int TEST_TIMEOUT = 2000000;
  localparam int BEAT_BYTES = LIB_DATA_W / 8;
  localparam string TEST_NAME = "lib_fetch";
  localparam int unsigned NO_SESSION = 32'hFFFF_FFFF;

  localparam int unsigned GOOD_LENGTHS[6] = '{32, 48, 256, 272, 4080, 4096};
  localparam int unsigned BAD_LENGTHS[7] = '{0, 16, 40, 4104, 4112, 4600, 8176};

  // ==========================================================================
  // Clock, resets and links
  // ==========================================================================

  logic clk = 1'b0;
  logic sys_rst_n;
  logic mgr_rst_n;
  logic rst_n;

  always #1.5 clk = ~clk;

  assign rst_n = sys_rst_n && mgr_rst_n;

  cist_fetch_if fetch ();
  cist_axi_if #(
      .DATA_W(LIB_DATA_W),
      .ID_W  (LIB_ID_W)
  ) axi ();
  cist_img_if img ();
  cist_wimg_if wimg ();

  // Wrapper images are exercised at the top level
  assign wimg.valid = 1'b0;
  assign wimg.sof   = 1'b0;
  assign wimg.cut   = 1'b0;
  assign wimg.data  = '0;

  cist_lib_fetch u_dut (
      .clk_i     (clk),
      .sys_rst_ni(sys_rst_n),
      .rst_ni    (rst_n),
      .fetch     (fetch),
      .axi       (axi),
      .wimg      (wimg),
      .img       (img)
  );

  cist_lib_fetch_tb_dram u_dram (
      .clk_i (clk),
      .rst_ni(sys_rst_n),
      .axi   (axi)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  int unsigned                  errors;
  longint unsigned              cycle;

  fetch_case                    active;
  logic            [      63:0] got_words      [$];
  longint unsigned              got_word_cycle [$];
  bit                           end_seen;
  bit                           end_good;
  bit                           done_seen;
  desc_status_e                 done_status;
  int unsigned                  ready_pct;

  logic            [ADDR_W-1:0] expect_ar_addr;
  int unsigned                  expect_ar_left;
  int unsigned                  ar_count;
  longint unsigned              error_cycle;
  bit                           error_taken;

  typedef struct {
    int unsigned beats;
    int unsigned session;
  } burst_t;

  burst_t      owed              [$];
  int unsigned session;
  logic        rst_n_q;
  int unsigned presented_session;
  int unsigned active_session;
  int unsigned stale_beats;
  int unsigned held_across;
  logic        ar_valid_q;
  logic        ar_ready_q;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ==========================================================================
  // Image side
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      img.ready <= 1'b0;
    end else begin
      img.ready <= ($urandom_range(99) < ready_pct);
    end
  end

  always @(negedge clk) begin
    cycle++;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (img.valid && img.ready) begin
        if (active == null) begin
          fail("image output with no fetch running");
        end else if (end_seen) begin
          fail("image output after the end token");
        end else if (img.last) begin
          end_seen = 1'b1;
          end_good = img.good;
          if (!fetch.done_valid) begin
            fail("end token taken without done_valid");
          end
        end else begin
          got_words.push_back(img.data);
          got_word_cycle.push_back(cycle);
        end
      end
      if (fetch.done_valid) begin
        if (done_seen) begin
          fail("second done_valid for one fetch");
        end
        done_seen   = 1'b1;
        done_status = fetch.done_status;
        if (owed.size() != 0) begin
          fail($sformatf("image ended with %0d bursts still owed", owed.size()));
        end
      end
    end
  end

  // ==========================================================================
  // AXI monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (!sys_rst_n) begin
      owed.delete();
      ar_valid_q = 1'b0;
      ar_ready_q = 1'b0;
    end else begin
      if (rst_n && fetch.start_valid && fetch.start_ready) begin
        active_session = session;
      end

      // New presentations, stamped with the session that decided them
      if (axi.ar_valid && !(ar_valid_q && !ar_ready_q)) begin
        presented_session = session;
        foreach (owed[i]) begin
          if (owed[i].session != presented_session) begin
            fail("new AR while beats of the reset session are owed");
            break;
          end
        end
        if (active != null && rst_n) begin
          if (active.kind == CASE_ILLEGAL) begin
            fail("AR for an illegal descriptor");
          end
          if (error_taken) begin
            fail("AR presented after a read error");
          end
        end
      end

      // Accepted bursts
      if (axi.ar_valid && axi.ar_ready) begin
        owed.push_back('{beats: int'(axi.ar_len) + 1, session: presented_session});
        if (presented_session != session) begin
          held_across++;
        end
        if (presented_session == active_session && active != null) begin
          int unsigned beats;
          beats = (expect_ar_left > LIB_BURST_BEATS) ? LIB_BURST_BEATS : expect_ar_left;
          ar_count++;
          if (axi.ar_addr !== expect_ar_addr || int'(axi.ar_len) + 1 != beats) begin
            fail($sformatf(
                 "AR addr %h len %0d, expected %h len %0d",
                 axi.ar_addr,
                 axi.ar_len,
                 expect_ar_addr,
                 beats - 1
                 ));
          end
          expect_ar_addr = expect_ar_addr + ADDR_W'(LIB_BURST_BYTES);
          expect_ar_left = expect_ar_left - beats;
        end
      end
      if (owed.size() + int'(axi.ar_valid && !axi.ar_ready) > LIB_MAX_BURSTS) begin
        fail("more than four bursts outstanding");
      end

      // Read beats
      if (owed.size() != 0 && !axi.r_ready) begin
        fail("R not ready while beats are owed");
      end
      if (axi.r_valid && axi.r_ready) begin
        if (owed.size() == 0) begin
          fail("R beat with nothing owed");
        end else begin
          if (axi.r_resp != AXI_RESP_OKAY && owed[0].session == active_session && !error_taken) begin
            error_taken = 1'b1;
            error_cycle = cycle;
          end
          if (owed[0].session != session) begin
            stale_beats++;
          end
          owed[0].beats--;
          if (axi.r_last != (owed[0].beats == 0)) begin
            fail("RLAST out of place");
          end
          if (owed[0].beats == 0) begin
            void'(owed.pop_front());
          end
        end
      end

      ar_valid_q = axi.ar_valid;
      ar_ready_q = axi.ar_ready;
    end
    if (!rst_n && rst_n_q) begin
      session++;
    end
    rst_n_q = rst_n;
  end

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================

  task automatic load_image(fetch_case c);
    u_dram.bad_beat.delete();
    if (c.kind == CASE_ILLEGAL) begin
      return;
    end
    foreach (c.bytes[i]) begin
      u_dram.mem[c.addr+ADDR_W'(i)] = c.bytes[i];
    end
    if (c.kind == CASE_AXI_BAD) begin
      u_dram.bad_beat[c.addr+ADDR_W'(BEAT_BYTES*c.error_beat)] = 1'b1;
    end
  endtask

  // Drives start from the current cycle on, so it can meet a reset edge
  task automatic begin_fetch(fetch_case c);
    int unsigned waited;
    load_image(c);
    active         = c;
    active_session = NO_SESSION;
    ready_pct      = c.ready_pct;
    got_words.delete();
    got_word_cycle.delete();
    end_seen       = 1'b0;
    done_seen      = 1'b0;
    error_taken    = 1'b0;
    ar_count       = 0;
    expect_ar_addr = c.addr;
    expect_ar_left = c.length / BEAT_BYTES;
    fetch.start_valid <= 1'b1;
    fetch.desc        <= c.desc();
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(fetch.start_valid && fetch.start_ready && rst_n) && waited < FETCH_TIMEOUT);
    if (waited == FETCH_TIMEOUT) begin
      fail($sformatf("%s: start not taken", c.name()));
    end
    fetch.start_valid <= 1'b0;
  endtask

  task automatic finish_fetch(fetch_case c);
    int unsigned waited;
    int unsigned words;
    int unsigned late;
    waited = 0;
    while (!done_seen && waited < FETCH_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    words = c.length / 8;
    if (!done_seen) begin
      fail($sformatf("%s: no done after %0d cycles", c.name(), waited));
    end else if (!end_seen) begin
      fail($sformatf("%s: done without an end token", c.name()));
    end
    if (done_status != c.expected_status()) begin
      fail($sformatf("%s: status %s", c.name(), done_status.name()));
    end
    if (end_good != (c.kind == CASE_GOOD)) begin
      fail($sformatf("%s: end token good=%0b", c.name(), end_good));
    end
    case (c.kind)
      CASE_GOOD, CASE_CRC_BAD: begin
        if (got_words.size() != words) begin
          fail($sformatf("%s: %0d words, expected %0d", c.name(), got_words.size(), words));
        end
      end
      CASE_AXI_BAD: begin
        if (!error_taken) begin
          fail($sformatf("%s: the bad beat was never delivered", c.name()));
        end
        if (got_words.size() > 2 * c.error_beat) begin
          fail($sformatf(
               "%s: %0d words sent past the bad beat %0d", c.name(), got_words.size(), c.error_beat
               ));
        end
        late = 0;
        foreach (got_word_cycle[i]) begin
          if (got_word_cycle[i] > error_cycle + 2) begin
            late++;
          end
        end
        if (late > 1) begin
          fail($sformatf("%s: %0d words sent after the read error", c.name(), late));
        end
      end
      default: begin
        if (got_words.size() != 0 || ar_count != 0) begin
          fail($sformatf(
               "%s: illegal descriptor gave %0d words and %0d ARs",
               c.name(),
               got_words.size(),
               ar_count
               ));
        end
      end
    endcase
    if (c.kind != CASE_ILLEGAL && c.kind != CASE_AXI_BAD && ar_count != (c.length + 255) / 256)
    begin
      fail($sformatf("%s: %0d bursts", c.name(), ar_count));
    end
    foreach (got_words[i]) begin
      if (i < words && got_words[i] !== c.word(i)) begin
        fail($sformatf("%s: word %0d is %h, expected %h", c.name(), i, got_words[i], c.word(i)));
        break;
      end
    end
    active = null;
  endtask

  task automatic run_fetch(fetch_case c);
    begin_fetch(c);
    finish_fetch(c);
  endtask

  function automatic logic [ADDR_W-1:0] random_addr();
    return {8'($urandom), 24'($urandom), 8'h00};
  endfunction

  function automatic int unsigned random_length();
    return 16 * $urandom_range(256, 2);
  endfunction

  // ==========================================================================
  // Manager reset in mid-fetch
  // ==========================================================================

  // Resets the manager once the fetch has bursts owed, optionally with an AR
  // held off, and starts a clean fetch in the first cycle after the reset.
  task automatic reset_during_fetch(bit hold_ar, int unsigned reset_cycles);
    fetch_case   cut;
    fetch_case   next;
    int unsigned waited;
    int unsigned stale_before;
    int unsigned held_before;
    cut                  = new(CASE_GOOD, random_addr(), 4096, 50);
    u_dram.extra_latency = 10;
    begin_fetch(cut);
    waited = 0;
    while (owed.size() < 2 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (owed.size() < 2) begin
      fail("reset test: bursts never became outstanding");
    end
    if (hold_ar) begin
      u_dram.ar_block = 1'b1;
      while (!(axi.ar_valid && !axi.ar_ready) && waited < 4000) begin
        @(posedge clk);
        waited++;
      end
      if (!axi.ar_valid) begin
        fail("reset test: no AR to hold across the reset");
      end
    end
    stale_before = stale_beats;
    held_before  = held_across;
    mgr_rst_n <= 1'b0;
    @(posedge clk);
    active = null;
    repeat (reset_cycles - 1) @(posedge clk);
    mgr_rst_n <= 1'b1;
    next = new(CASE_GOOD, random_addr(), random_length(), 80);
    fork
      begin
        repeat (20) @(posedge clk);
        u_dram.ar_block = 1'b0;
      end
    join_none
    begin_fetch(next);
    finish_fetch(next);
    u_dram.extra_latency = 40;
    if (stale_beats == stale_before) begin
      fail("reset test: no beat of the reset session arrived afterwards");
    end
    if (hold_ar && held_across != held_before + 1) begin
      fail("reset test: the held AR was not completed after the reset");
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    byte unsigned check_bytes[];
    fetch_case c;

    errors            = 0;
    cycle             = 0;
    session           = 0;
    stale_beats       = 0;
    held_across       = 0;
    ready_pct         = 100;
    active            = null;
    sys_rst_n         = 1'b0;
    mgr_rst_n         = 1'b0;
    fetch.start_valid = 1'b0;
    fetch.from_wrapper = 1'b0;
    fetch.abandon     = 1'b0;
    fetch.desc        = '0;

    // Reference CRC
    check_bytes       = new[9];
    foreach (check_bytes[i]) begin
      check_bytes[i] = 8'(8'h31 + i);
    end
    if (crc32c_ref(check_bytes) != 32'hE306_9283) begin
      fail($sformatf("reference CRC of 123456789 is %h", crc32c_ref(check_bytes)));
    end

    repeat (5) @(posedge clk);
    sys_rst_n <= 1'b1;
    mgr_rst_n <= 1'b1;
    @(posedge clk);

    // Directed sizes
    foreach (GOOD_LENGTHS[i]) begin
      c = new(CASE_GOOD, random_addr(), GOOD_LENGTHS[i], 100);
      run_fetch(c);
    end

    // Illegal descriptors
    c = new(CASE_ILLEGAL, random_addr() | 40'h10, 256, 100);
    run_fetch(c);
    c = new(CASE_ILLEGAL, random_addr() | 40'h80, 256, 100);
    run_fetch(c);
    foreach (BAD_LENGTHS[i]) begin
      c = new(CASE_ILLEGAL, random_addr(), BAD_LENGTHS[i], 100);
      run_fetch(c);
    end

    // CRC and read errors, first and last beats included
    c = new(CASE_CRC_BAD, random_addr(), 1024, 60);
    run_fetch(c);
    c            = new(CASE_AXI_BAD, random_addr(), 2048, 60);
    c.error_beat = 0;
    run_fetch(c);
    c            = new(CASE_AXI_BAD, random_addr(), 2048, 60);
    c.error_beat = 127;
    run_fetch(c);
    c            = new(CASE_AXI_BAD, random_addr(), 4096, 100);
    c.error_beat = 40;
    run_fetch(c);

    // Errors near the first burst end, where a fifth burst would be issued
    u_dram.r_gap_pct    = 0;
    u_dram.ar_ready_pct = 100;
    for (int beat = 15; beat < 19; beat++) begin
      c            = new(CASE_AXI_BAD, random_addr(), 1088, 100);
      c.error_beat = beat;
      run_fetch(c);
    end
    u_dram.r_gap_pct    = 20;
    u_dram.ar_ready_pct = 70;

    // A good fetch right after the errors
    c                   = new(CASE_GOOD, random_addr(), 4096, 100);
    run_fetch(c);

    // Manager reset with bursts owed, with and without an AR held
    reset_during_fetch(1'b1, 3);
    reset_during_fetch(1'b0, 1);
    reset_during_fetch(1'b1, 60);
    reset_during_fetch(1'b0, 200);

    // Random mix
    for (int n = 0; n < NUM_RANDOM; n++) begin
      int unsigned pick;
      case_kind_e  kind;
      pick = $urandom_range(99);
      kind = (pick < 65) ? CASE_GOOD : (pick < 77) ? CASE_CRC_BAD :
             (pick < 90) ? CASE_AXI_BAD : CASE_ILLEGAL;
      u_dram.ar_ready_pct = $urandom_range(100, 20);
      u_dram.r_gap_pct = $urandom_range(60);
      u_dram.extra_latency = $urandom_range(80);
      if (kind == CASE_ILLEGAL) begin
        c = new(
            kind,
            random_addr() | ADDR_W'(16 * $urandom_range(
                1, 15
            )),
            random_length(),
            $urandom_range(
                100, 10
            )
        );
      end else begin
        c = new(kind, random_addr(), random_length(), $urandom_range(100, 10));
      end
      run_fetch(c);
    end

    // Chip reset in mid-fetch, then a clean fetch
    c = new(CASE_GOOD, random_addr(), 4096, 30);
    begin_fetch(c);
    repeat (120) @(posedge clk);
    sys_rst_n <= 1'b0;
    @(posedge clk);
    active = null;
    repeat (3) @(posedge clk);
    sys_rst_n <= 1'b1;
    c = new(CASE_GOOD, random_addr(), random_length(), 90);
    run_fetch(c);

    repeat (20) @(posedge clk);
    finish_test();
  end

  initial begin
    repeat (TEST_TIMEOUT) @(posedge clk);
    fail("test timeout");
    finish_test();
  end

  function automatic void finish_test();
    if (errors == 0) begin
      $display("PASS %s", TEST_NAME);
      $finish;
    end else begin
      $display("FAIL %s", TEST_NAME);
      $fatal(1, "%0d errors", errors);
    end
  endfunction

endmodule
