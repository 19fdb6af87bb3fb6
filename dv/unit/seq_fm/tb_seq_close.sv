// ============================================================================
// tb_seq_close.sv : epoch close while a wrapper image is awaited
// ============================================================================

module tb_seq_close;
  import cist_pkg::*;
  import seq_fm_tb_pkg::*;
  import cist_lib_fetch_tb_pkg::crc32c_ref;

  parameter int NUM_CLUSTERS = 4;
  localparam int NUM_CORES = NUM_CLUSTERS * CORES_PER_CLUSTER;

  localparam int SN_A = 3;
  localparam int IMG_BYTES = 128;
  localparam int IMG_WORDS = IMG_BYTES / 8;
  localparam int WORDS_BEFORE_CLOSE = 5;
  localparam int WAIT_CYCLES = 300;
  localparam int STEP_LIMIT = 5000;
  localparam int CLOSE_LIMIT = 3000;

  typedef enum int {
    CLOSE_WRITE,
    CLOSE_TEST_EN,
    CLOSE_DEADLINE
  } close_kind_e;

  typedef struct {
    bit          sof;
    bit          cut;
    logic [63:0] data;
  } token_t;

  `include "seq_fm_harness.svh"

  // ==========================================================================
  // Library fetch and ring stand-in
  // ==========================================================================

  cist_fetch_if ring_view ();
  cist_axi_if #(
      .DATA_W(LIB_DATA_W),
      .ID_W  (LIB_ID_W)
  ) axi ();
  cist_img_if img ();
  cist_wimg_if wimg ();

  cist_lib_fetch u_fetch (
      .clk_i     (clk),
      .sys_rst_ni(rst_n),
      .rst_ni    (rst_n),
      .fetch     (fetch_link),
      .axi       (axi),
      .wimg      (wimg),
      .img       (img)
  );

  seq_fm_ring #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_ring (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .ring     (ring_link),
      .fetch_mon(ring_view),
      .verdict  (verdict_link),
      .clstat   (clstat)
  );

  // The ring stand-in judges an image by its end token, as the ring head does
  assign ring_view.done_valid     = img.valid && img.ready && img.last;
  assign ring_view.done_status    = img.good ? DESC_GOOD : DESC_CRC_ERR;
  assign ring_view.done_abandoned = 1'b0;

  // ==========================================================================
  // AXI slave that is never addressed
  // ==========================================================================

  assign axi.ar_ready = 1'b1;
  assign axi.r_id     = '0;
  assign axi.r_data   = '0;
  assign axi.r_resp   = '0;
  assign axi.r_last   = 1'b0;
  assign axi.r_valid  = 1'b0;
  assign axi.aw_ready = 1'b0;
  assign axi.w_ready  = 1'b0;
  assign axi.b_id     = '0;
  assign axi.b_resp   = '0;
  assign axi.b_valid  = 1'b0;

  always @(posedge clk) begin
    if (rst_n && axi.ar_valid) begin
      fail("AXI read of a wrapper image");
    end
  end

  // ==========================================================================
  // Wrapper crossing stand-in
  // ==========================================================================

  // Tokens wait here in push order, each shown until the fetch takes it
  token_t tokens[$];
  int     tokens_taken;

  always @(posedge clk) begin
    if (rst_n && wimg.valid && wimg.ready) begin
      void'(tokens.pop_front());
      tokens_taken++;
    end
    if (tokens.size() != 0) begin
      wimg.valid <= 1'b1;
      wimg.sof   <= tokens[0].sof;
      wimg.cut   <= tokens[0].cut;
      wimg.data  <= tokens[0].data;
    end else begin
      wimg.valid <= 1'b0;
      wimg.sof   <= 1'b0;
      wimg.cut   <= 1'b0;
      wimg.data  <= '0;
    end
  end

  // ==========================================================================
  // Image words towards the ring
  // ==========================================================================

  logic [63:0] image         [IMG_WORDS];
  logic [63:0] words_now     [        $];
  int          end_words     [        $];
  bit          end_good      [        $];
  bit          end_exact     [        $];
  int          fetch_starts;
  int          stall_at;

  // With stall_at set the ring head stops taking words once that many words of
  // the image have gone
  always @(posedge clk) begin
    if (!rst_n) begin
      img.ready <= 1'b0;
    end else begin
      if (fetch_link.start_valid && fetch_link.start_ready) begin
        fetch_starts++;
      end
      if (img.valid && img.ready) begin
        if (img.last) begin
          bit exact;
          exact = (words_now.size() == IMG_WORDS);
          foreach (words_now[i]) begin
            if ((i < IMG_WORDS) && (words_now[i] !== image[i])) begin
              exact = 0;
            end
          end
          end_words.push_back(words_now.size());
          end_good.push_back(img.good);
          end_exact.push_back(exact);
          words_now.delete();
        end else begin
          words_now.push_back(img.data);
        end
      end
      img.ready <= !((stall_at >= 0) && (words_now.size() >= stall_at))
                   && ($urandom_range(0, 3) != 0);
    end
  end

  // ==========================================================================
  // Pass map scoreboard
  // ==========================================================================

  logic [MAX_CORES-1:0] exp_row;
  logic [MAX_CORES-1:0] exp_prev;
  int                   tb_epochs;
  int                   closes_done;
  int                   passes;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fm_link.epoch_open) begin
        tb_epochs++;
      end
      if (fm_link.open_done) begin
        exp_row = '0;
      end
      if (verdict_link.valid && verdict_link.ready) begin
        verdict_t v;
        v = verdict_link.verdict;
        if ((int'(v.meta.epoch) == (tb_epochs % (1 << EPOCH_W))) && (int'(v.meta.snippet) == SN_A)
            && (v.meta.vclass inside {CLASS_PASS, CLASS_TRANSIENT})) begin
          exp_row[v.meta.core] = 1'b1;
          passes++;
        end
      end
      if (fm_link.epoch_close && !u_ring.all_idle()) begin
        fail("maps swapped while a cluster, the ring or the intake was busy");
      end
      if (fm_link.close_done) begin
        exp_prev = exp_row;
        closes_done++;
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic push_token(bit sof, bit cut, logic [63:0] data);
    token_t t;
    t.sof  = sof;
    t.cut  = cut;
    t.data = data;
    tokens.push_back(t);
  endtask

  task automatic push_words(int first, int count);
    for (int i = first; i < first + count; i++) begin
      push_token(1'b0, 1'b0, image[i]);
    end
  endtask

  task automatic push_image();
    push_token(1'b1, 1'b0, '0);
    push_words(0, IMG_WORDS);
  endtask

  task automatic reset_all();
    byte unsigned bytes[];
    rst_n <= 1'b0;
    ctl_link.test_en        = 1'b0;
    ctl_link.epoch_auto     = 1'b0;
    ctl_link.epoch_deadline = '0;
    ctl_link.img_src        = 1'b1;
    wait_cycles(4);
    u_ring.clear();
    u_regs.clear_tables();
    u_regs.clear_irqs();
    tokens.delete();
    words_now.delete();
    end_words.delete();
    end_good.delete();
    end_exact.delete();
    tokens_taken = 0;
    fetch_starts = 0;
    stall_at     = -1;
    tb_epochs    = 0;
    closes_done  = 0;
    passes       = 0;
    exp_row      = '0;
    exp_prev     = '0;
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      u_ring.lag[k] = 1;
    end
    u_ring.run_enable   = 1;
    u_ring.start_div    = 4;
    u_ring.run_min      = 300;
    u_ring.run_max      = 500;
    u_ring.last_run_min = 300;
    u_ring.last_run_max = 500;

    bytes = new[IMG_BYTES];
    foreach (bytes[i]) begin
      bytes[i] = 8'($urandom);
    end
    for (int w = 0; w < IMG_WORDS; w++) begin
      for (int b = 0; b < 8; b++) begin
        image[w][8*b+:8] = bytes[8*w+b];
      end
    end
    u_regs.set_desc(SN_A, 1, DESC_NEW, IMG_BYTES);
    u_regs.desc_mem[SN_A].crc = crc32c_ref(bytes);
    u_regs.rot_table[0]       = SNIP_W'(SN_A);
    ctl_link.rot_len          = 9'd1;
    ctl_link.window_len       = 200;
    wait_cycles(2);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // One close while the fetch waits for the wrapper
  // ==========================================================================

  // With first_image set the tester pushes an image before the open, the
  // cores run it, and the snippet is picked again while its passes are on
  // their way. Without it the first fetch of the epoch waits. With after_sof
  // set the tester pushes a start and a few words of the awaited image before
  // the close, and the rest of it after. With push_early set the tester pushes
  // as soon as the close is requested, otherwise once the close is complete.
  // With offered_word set the ring head stops taking words before that word,
  // so the close finds it offered, and takes it only after the close.
  task automatic run_case(close_kind_e kind, bit after_sof, bit first_image, bit push_early,
                          int offered_word = -1);
    string        what;
    bit           offered;
    int           images;
    int           pushed_after;
    int           left_before;
    int           words_before;
    int           words_cut;
    int           tokens_left;
    logic [MAX_CORES-1:0] row;
    desc_status_e status_before;

    what = $sformatf("%s, %s, %s, %s%s", kind.name(), after_sof ? "after the sof" : "before the sof",
                     first_image ? "second image" : "first image",
                     push_early ? "pushes at the close" : "pushes after the close",
                     (offered_word >= 0) ? $sformatf(", word %0d offered", offered_word) : "");
    offered      = (offered_word >= 0);
    words_before = (offered && (offered_word >= WORDS_BEFORE_CLOSE)) ? offered_word + 1
                                                                     : WORDS_BEFORE_CLOSE;
    words_cut    = !after_sof ? 0 : offered ? offered_word + 1 : WORDS_BEFORE_CLOSE;
    tokens_left  = !after_sof ? 0 : offered ? words_before - offered_word - 1 : 0;
    $display("[%0d] close %s", cycle, what);
    reset_all();
    images = first_image ? 1 : 0;

    // Open and reach the fetch that waits
    if (first_image) begin
      push_image();
    end
    ctl_link.test_en = 1'b1;
    u_regs.pulse_open();
    wait_for(fetch_starts, images + 1, STEP_LIMIT, {what, ": awaited fetch started"});
    if (first_image) begin
      expect_eq({what, ": first image ends"}, end_words.size(), 1);
      if (end_words.size() == 1) begin
        expect_eq({what, ": first image good"}, end_good[0] && end_exact[0], 1);
      end
    end
    wait_cycles(WAIT_CYCLES);
    expect_eq({what, ": images ended while waiting"}, end_words.size(), images);
    expect_eq({what, ": epoch open while waiting"}, ctl_link.epoch_is_open, 1);
    status_before = desc_status_e'(u_regs.desc_mem[SN_A].status);
    expect_eq({what, ": status before the close"}, status_before,
              first_image ? DESC_GOOD : DESC_NEW);

    if (after_sof) begin
      stall_at = offered_word;
      push_token(1'b1, 1'b0, '0);
      push_words(0, words_before);
      left_before = 0;
      while ((offered ? !(img.valid && !img.last && (words_now.size() == offered_word))
                      : (tokens.size() != 0))
             && (left_before < STEP_LIMIT)) begin
        @(posedge clk);
        left_before++;
      end
      expect_eq({what, ": tokens taken before the close"}, tokens.size(), tokens_left + offered);
      expect_eq({what, ": word offered before the close"}, img.valid, offered);
    end
    u_regs.clear_irqs();

    // The close
    case (kind)
      CLOSE_WRITE:   u_regs.pulse_close();
      CLOSE_TEST_EN: ctl_link.test_en = 1'b0;
      default:       ctl_link.epoch_deadline = 32'd1;
    endcase
    left_before = 0;
    while (!u_sequencer.close_req_q && (left_before < 8)) begin
      @(posedge clk);
      left_before++;
    end
    if (!u_sequencer.close_req_q) begin
      fail({what, ": close not requested"});
    end
    if (offered) begin
      wait_cycles(10);
      expect_eq({what, ": offered word held over the close"}, img.valid && !img.last, 1);
      expect_eq({what, ": offered word"}, img.data, image[offered_word]);
      stall_at    = -1;
      left_before = 0;
      while ((tokens.size() > tokens_left) && (left_before < STEP_LIMIT)) begin
        @(posedge clk);
        left_before++;
      end
      wait_cycles(10);
      expect_eq({what, ": tokens after the offered word"}, tokens.size(), tokens_left);
    end

    // The tester goes on: the rest of the cut image, then the next epoch's
    if (!push_early) begin
      wait_for(closes_done, 1, CLOSE_LIMIT, {what, ": epoch close"});
    end
    if (after_sof) begin
      push_words(words_before, IMG_WORDS - words_before);
    end
    push_image();
    pushed_after = tokens.size();
    if (push_early) begin
      wait_for(closes_done, 1, CLOSE_LIMIT, {what, ": epoch close"});
    end
    wait_cycles(10);
    expect_eq({what, ": tokens left for the next fetch"}, tokens.size(), pushed_after);
    expect_eq({what, ": images ended"}, end_words.size(), images + 1);
    if (end_words.size() == images + 1) begin
      expect_eq({what, ": abandoned image ends bad"}, end_good[images], 0);
      expect_eq({what, ": words of the abandoned image"}, end_words[images], words_cut);
    end
    expect_eq({what, ": status kept"}, u_regs.desc_mem[SN_A].status, status_before);
    expect_eq({what, ": status writes"}, u_regs.status_writes[SN_A], images);
    expect_eq({what, ": IMAGE_BAD"}, u_regs.irq_count[IRQ_IMAGE_BAD], 0);
    expect_eq({what, ": EPOCH_DONE"}, u_regs.irq_count[IRQ_EPOCH_DONE], 0);
    expect_eq({what, ": EPOCH_MISSED"}, u_regs.irq_count[IRQ_EPOCH_MISSED],
              kind == CLOSE_DEADLINE);
    expect_eq({what, ": epoch count"}, ctl_link.epoch_count, 1);
    expect_eq({what, ": open after the close"}, ctl_link.epoch_is_open, 0);
    expect_eq({what, ": busy after the close"}, ctl_link.busy, 0);
    if (first_image && (passes == 0)) begin
      fail({what, ": no pass recorded"});
    end
    u_regs.pass_read(SN_A, 1, row);
    expect_eq({what, ": previous map row"}, row, exp_prev);

    // The next epoch takes the image pushed after the close
    ctl_link.epoch_deadline = '0;
    ctl_link.test_en        = 1'b1;
    u_regs.clear_irqs();
    u_regs.pulse_open();
    wait_for(tb_epochs, 2, STEP_LIMIT, {what, ": second open"});
    images = end_words.size();
    begin
      int waited = 0;
      while ((end_words.size() == images) && (waited < STEP_LIMIT)) begin
        @(posedge clk);
        waited++;
      end
    end
    if (end_words.size() == images) begin
      fail({what, ": image of the next epoch never ended"});
    end else begin
      expect_eq({what, ": next image good"}, end_good[images], 1);
      expect_eq({what, ": next image words"}, end_exact[images], 1);
    end
    wait_cycles(40);
    expect_eq({what, ": tokens after the next image"}, tokens.size(), 0);
    expect_eq({what, ": next status"}, u_regs.desc_mem[SN_A].status, DESC_GOOD);
    ctl_link.test_en = 1'b0;
    wait_for(closes_done, 2, CLOSE_LIMIT * 4, {what, ": second close"});
    expect_eq({what, ": epoch count after the next epoch"}, ctl_link.epoch_count, 2);
    expect_eq({what, ": IMAGE_BAD in the next epoch"}, u_regs.irq_count[IRQ_IMAGE_BAD], 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    run_case(CLOSE_WRITE, 1'b0, 1'b1, 1'b0);
    run_case(CLOSE_WRITE, 1'b1, 1'b1, 1'b0);
    run_case(CLOSE_TEST_EN, 1'b0, 1'b1, 1'b0);
    run_case(CLOSE_TEST_EN, 1'b1, 1'b1, 1'b0);
    run_case(CLOSE_DEADLINE, 1'b0, 1'b1, 1'b0);
    run_case(CLOSE_DEADLINE, 1'b1, 1'b1, 1'b0);
    run_case(CLOSE_WRITE, 1'b0, 1'b1, 1'b1);
    run_case(CLOSE_TEST_EN, 1'b1, 1'b1, 1'b1);
    run_case(CLOSE_WRITE, 1'b0, 1'b0, 1'b0);
    run_case(CLOSE_DEADLINE, 1'b1, 1'b0, 1'b1);
    run_case(CLOSE_WRITE, 1'b1, 1'b1, 1'b0, 0);
    run_case(CLOSE_DEADLINE, 1'b1, 1'b0, 1'b1, 0);
    run_case(CLOSE_TEST_EN, 1'b1, 1'b1, 1'b0, IMG_WORDS - 1);

    finish_run("seq_close");
  end

  initial begin
    #(1_500_000);
    $display("FAIL seq_close");
    $fatal(1, "FAIL seq_close: time limit");
  end

endmodule
