// ============================================================================
// cist_ring_head_tb.sv : ring head framing and intake testbench
// ============================================================================

module cist_ring_head_tb;
  import cist_pkg::*;

  localparam int NUM_CLUSTERS = 3;
  localparam int NUM_IMAGES = 40;
  localparam int NUM_CMDS = 150;
  localparam int NUM_VERDICTS = 600;
  localparam int TEST_TIMEOUT = 400000;
  localparam string TEST_NAME = "ring_head";

  typedef enum int {
    REF_IDLE,
    REF_NEED,
    REF_DATA
  } ref_state_e;

  typedef struct {
    img_start_t           start;
    logic [MAX_CORES-1:0] need;
    logic [63:0]          words[$];
    bit                   good;
  } image_t;

  // ==========================================================================
  // Clock, reset and links
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #1.5 clk = ~clk;

  cist_ringctl_if ctl ();
  cist_img_if img ();
  cist_ring_if ring_out ();
  cist_ring_if ring_in ();
  cist_verdict_if verdict ();

  cist_ring_head #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ctl     (ctl),
      .img     (img),
      .ring_out(ring_out),
      .ring_in (ring_in),
      .verdict (verdict)
  );

  int unsigned        errors;
  bit                 traffic_on;
  int unsigned        reset_left;
  int unsigned        slot_pct;
  int unsigned        verdict_ready_pct;

  ref_state_e         ref_state;
  int unsigned        ref_image;
  int unsigned        ref_word;
  bit                 ref_slot1_due;
  bit                 ref_batch;
  int unsigned        ref_pairs_out;
  int unsigned        ref_intake;
  flit_t              expect_flit;
  bit                 expect_valid;
  verdict_t           intake             [$];
  int unsigned        verdicts_seen;
  int unsigned        cmds_back;
  int unsigned        images_done;
  int unsigned        slot_pairs;
  int unsigned        intake_full_cycles;
  logic        [63:0] stage_sig_q;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ==========================================================================
  // Ring stops
  // ==========================================================================

  // Each stop is one register. A stop with a verdict queued takes a free slot
  // pair and puts its VSIG and VMETA in place of SLOT0 and SLOT1.
  flit_t       stage         [NUM_CLUSTERS];
  verdict_t    to_send       [NUM_CLUSTERS] [$];
  bit          meta_due      [NUM_CLUSTERS];
  verdict_t    meta_value    [NUM_CLUSTERS];
  int unsigned verdicts_made;

  assign ring_in.flit = stage[NUM_CLUSTERS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (stage[k]) begin
        stage[k] <= '{kind: FLIT_IDLE, data: '0};
        meta_due[k] = 1'b0;
        to_send[k].delete();
      end
    end else begin
      for (int k = NUM_CLUSTERS - 1; k >= 0; k--) begin
        flit_t flit;
        flit = (k == 0) ? ring_out.flit : stage[k-1];
        if (meta_due[k]) begin
          if (flit.kind != FLIT_SLOT1) begin
            fail("SLOT1 missing behind SLOT0 at a stop");
          end
          flit        = '{kind: FLIT_VMETA, data: meta_value[k].meta};
          meta_due[k] = 1'b0;
        end else if (flit.kind == FLIT_SLOT0 && to_send[k].size() != 0 && $urandom_range(
                99
            ) < slot_pct) begin
          meta_value[k] = to_send[k].pop_front();
          flit          = '{kind: FLIT_VSIG, data: meta_value[k].signature};
          meta_due[k]   = 1'b1;
        end
        stage[k] <= flit;
      end
      if (traffic_on && verdicts_made < NUM_VERDICTS && $urandom_range(99) < 2) begin
        verdict_t v;
        v.meta      = {$urandom, $urandom};
        v.signature = {$urandom, $urandom};
        to_send[$urandom_range(NUM_CLUSTERS-1)].push_back(v);
        verdicts_made++;
      end
    end
  end

  // ==========================================================================
  // Sequencer and image source
  // ==========================================================================

  image_t      images         [$];
  int unsigned images_made;
  int unsigned cmds_made;
  int unsigned next_ctl_image;
  int unsigned next_src_image;
  int unsigned next_src_word;

  function automatic image_t make_image();
    image_t image;
    int unsigned words;
    image.start         = '0;
    image.start.snippet = 8'($urandom);
    image.start.epoch   = 4'($urandom);
    words               = 4 * $urandom_range(128, 4);
    image.start.length  = IMG_LEN_W'(8 * words);
    image.need          = {$urandom, $urandom};
    image.good          = ($urandom_range(3) != 0);
    for (int w = 0; w < words; w++) begin
      image.words.push_back({$urandom, $urandom});
    end
    return image;
  endfunction

  // A manager reset is driven from here, so that the command raised in its
  // last cycle cannot race with the reset itself.
  always @(posedge clk) begin
    if (reset_left != 0) begin
      reset_left--;
      rst_n         <= (reset_left == 0);
      ctl.cmd_valid <= (reset_left == 0);
      ctl.cmd       <= '{op: CMD_EPOCH_OPEN, epoch: 4'hA, default: '0};
      ctl.img_valid <= 1'b0;
      img.valid     <= 1'b0;
      if (reset_left == 0) begin
        verdicts_made = 0;
        verdicts_seen = 0;
        images.delete();
        images_made    = 0;
        next_ctl_image = 0;
        next_src_image = 0;
        next_src_word  = 0;
        ref_image      = 0;
        images_done    = 0;
      end
    end else if (!rst_n) begin
      ctl.cmd_valid <= 1'b0;
      ctl.img_valid <= 1'b0;
      img.valid     <= 1'b0;
    end else begin
      // Commands, held until taken
      if (!ctl.cmd_valid || ctl.cmd_ready) begin
        if (traffic_on && cmds_made < NUM_CMDS && $urandom_range(99) < 4) begin
          cmd_t cmd;
          cmd       = '0;
          cmd.op    = cmd_op_e'($urandom_range(6, 1));
          cmd.core  = CORE_ID_W'($urandom);
          cmd.epoch = EPOCH_W'($urandom);
          ctl.cmd       <= cmd;
          ctl.cmd_valid <= 1'b1;
          cmds_made++;
        end else begin
          ctl.cmd_valid <= 1'b0;
        end
      end

      // Image requests, the next one raised as soon as the last is taken
      if (ctl.img_valid && ctl.img_ready) begin
        next_ctl_image++;
      end
      if (!ctl.img_valid || ctl.img_ready) begin
        if (traffic_on && images_made < NUM_IMAGES && next_ctl_image == images_made
            && $urandom_range(
                99
            ) < 20) begin
          images.push_back(make_image());
          images_made++;
        end
        if (next_ctl_image < images_made) begin
          ctl.img_valid <= 1'b1;
          ctl.img_start <= images[next_ctl_image].start;
          ctl.img_need  <= images[next_ctl_image].need;
        end else begin
          ctl.img_valid <= 1'b0;
          ctl.img_start <= 'x;
          ctl.img_need  <= 'x;
        end
      end

      // Image words, which may run ahead of the framing
      if (img.valid && img.ready) begin
        if (img.last) begin
          next_src_image++;
          next_src_word = 0;
        end else begin
          next_src_word++;
        end
      end
      if (!img.valid || img.ready) begin
        if (next_src_image < images_made && $urandom_range(99) < 70) begin
          img.valid <= 1'b1;
          if (next_src_word == images[next_src_image].words.size()) begin
            img.last <= 1'b1;
            img.good <= images[next_src_image].good;
            img.data <= 'x;
          end else begin
            img.last <= 1'b0;
            img.good <= 1'b0;
            img.data <= images[next_src_image].words[next_src_word];
          end
        end else begin
          img.valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    verdict.ready <= rst_n && ($urandom_range(99) < verdict_ready_pct);
  end

  // ==========================================================================
  // Reference of the launch choice
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_state     = REF_IDLE;
      ref_slot1_due = 1'b0;
      ref_batch     = 1'b0;
      ref_pairs_out = 0;
      ref_intake    = 0;
      expect_valid  = 1'b0;
      ref_word      = 0;
      intake.delete();
    end else begin
      bit    img_want;
      flit_t launch;

      // Flit launched in the previous cycle
      if (expect_valid && ring_out.flit !== expect_flit) begin
        fail($sformatf(
             "launched %s %h, expected %s %h",
             ring_out.flit.kind.name(),
             ring_out.flit.data,
             expect_flit.kind.name(),
             expect_flit.data
             ));
      end

      // Outputs from the state before this cycle
      if (verdict.valid != (intake.size() != 0)) begin
        fail("verdict valid does not match the intake");
      end else if (verdict.valid && verdict.verdict !== intake[0]) begin
        fail("verdict differs from the one sent");
      end
      if (ctl.up_idle != (ref_pairs_out == 0 && ref_intake == 0)) begin
        fail("up_idle wrong");
      end

      if (ref_intake == INTAKE_DEPTH) begin
        intake_full_cycles++;
      end

      // This cycle's choice
      img_want = (ref_state == REF_IDLE && ctl.img_valid) || (ref_state == REF_NEED)
                 || (ref_state == REF_DATA && img.valid);
      launch = '{kind: FLIT_IDLE, data: '0};
      if (ref_slot1_due) begin
        launch.kind   = FLIT_SLOT1;
        ref_slot1_due = 1'b0;
      end else if (ctl.cmd_valid) begin
        launch = '{kind: FLIT_CMD, data: ctl.cmd};
      end else if (img_want) begin
        case (ref_state)
          REF_IDLE: begin
            launch    = '{kind: FLIT_IMG_START, data: images[ref_image].start};
            ref_state = REF_NEED;
          end
          REF_NEED: begin
            launch    = '{kind: FLIT_IMG_NEED, data: images[ref_image].need};
            ref_state = REF_DATA;
          end
          default: begin
            if (img.last) begin
              launch    = '{kind: FLIT_IMG_END, data: 64'(images[ref_image].good)};
              ref_state = REF_IDLE;
              ref_image++;
              ref_word = 0;
            end else begin
              launch = '{kind: FLIT_IMG_DATA, data: images[ref_image].words[ref_word]};
              ref_word++;
            end
          end
        endcase
      end else if ((ref_pairs_out == 0 || ref_batch) && ref_pairs_out + ref_intake < INTAKE_DEPTH)
      begin
        launch.kind   = FLIT_SLOT0;
        ref_slot1_due = 1'b1;
        ref_batch     = 1'b1;
        ref_pairs_out++;
        slot_pairs++;
      end
      expect_flit  = launch;
      expect_valid = 1'b1;

      // Handshakes that must match the choice
      if (ctl.cmd_ready != (launch.kind == FLIT_CMD)) begin
        fail("cmd_ready out of step with the CMD launch");
      end
      if (ctl.img_ready != (launch.kind == FLIT_IMG_START)) begin
        fail("img_ready out of step with the IMG_START launch");
      end
      if (img.ready != (launch.kind == FLIT_IMG_DATA || launch.kind == FLIT_IMG_END)) begin
        fail("image word popped out of step with its launch");
      end
      if (ctl.img_end_sent != (launch.kind == FLIT_IMG_END)) begin
        fail("img_end_sent out of step with the IMG_END launch");
      end
      if (ctl.img_end_sent) begin
        images_done++;
        if (ctl.img_end_good != images[ref_image-1].good) begin
          fail("img_end_good wrong");
        end
      end

      // Returning flits
      if (ring_in.flit.kind == FLIT_SLOT1) begin
        ref_pairs_out--;
        ref_batch = 1'b0;
      end
      if (ring_in.flit.kind == FLIT_VMETA) begin
        verdict_t v;
        v.meta      = ring_in.flit.data;
        v.signature = stage_sig_q;
        intake.push_back(v);
        ref_pairs_out--;
        ref_batch = 1'b0;
        ref_intake++;
      end
      if (ctl.cmd_back != (ring_in.flit.kind == FLIT_CMD)) begin
        fail("cmd_back does not match the returning flit");
      end
      if (ctl.cmd_back) begin
        cmds_back++;
      end

      // Verdict taken
      if (verdict.valid && verdict.ready) begin
        void'(intake.pop_front());
        ref_intake--;
        verdicts_seen++;
      end

    end
  end

  // Signature of the VSIG flit just before a VMETA
  always @(posedge clk) begin
    stage_sig_q <= ring_in.flit.data;
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  task automatic wait_quiet();
    int unsigned waited;
    waited = 0;
    while (!(images_done == images_made && to_send_empty() && ctl.up_idle
             && !ctl.cmd_valid) && waited < TEST_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited == TEST_TIMEOUT) begin
      fail("ring never went quiet");
    end
  endtask

  function automatic bit to_send_empty();
    foreach (to_send[k]) begin
      if (to_send[k].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic manager_reset(int unsigned cycles);
    reset_left = cycles + 1;
    while (reset_left != 0) begin
      @(posedge clk);
    end
  endtask

  initial begin
    errors             = 0;
    traffic_on         = 1'b0;
    reset_left         = 0;
    slot_pct           = 60;
    verdict_ready_pct  = 50;
    images_made        = 0;
    cmds_made          = 0;
    verdicts_made      = 0;
    next_ctl_image     = 0;
    next_src_image     = 0;
    next_src_word      = 0;
    ref_image          = 0;
    verdicts_seen      = 0;
    cmds_back          = 0;
    images_done        = 0;
    slot_pairs         = 0;
    intake_full_cycles = 0;
    rst_n              = 1'b0;
    img.last           = 1'b0;
    img.good           = 1'b0;
    img.data           = '0;
    ctl.cmd            = '0;
    ctl.img_start      = '0;
    ctl.img_need       = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic, with a slow intake so slot pairs wait for free entries
    traffic_on = 1'b1;
    repeat (20000) @(posedge clk);
    verdict_ready_pct = 0;
    repeat (5000) @(posedge clk);
    verdict_ready_pct = 80;

    // Manager reset in mid-traffic, then a command in its first cycle
    if (intake_full_cycles == 0) begin
      fail("the verdict intake never filled");
    end
    manager_reset(3);
    repeat (12000) @(posedge clk);
    traffic_on = 1'b0;
    wait_quiet();

    if (images_done != images_made || images_made == 0) begin
      fail($sformatf("%0d of %0d images ended", images_done, images_made));
    end
    if (verdicts_seen != verdicts_made || verdicts_made == 0) begin
      fail($sformatf("%0d of %0d verdicts delivered", verdicts_seen, verdicts_made));
    end
    if (cmds_back == 0 || slot_pairs == 0) begin
      fail("no command or slot pair went round the ring");
    end
    $display("%0d images, %0d commands back, %0d verdicts, %0d slot pairs", images_made, cmds_back,
             verdicts_seen, slot_pairs);
    finish_test();
  end

  initial begin
    repeat (TEST_TIMEOUT) @(posedge clk);
    fail($sformatf(
         "test timeout: images %0d of %0d, up_idle %b, cmd_valid %b, to_send empty %b, state %0d",
         images_done,
         images_made,
         ctl.up_idle,
         ctl.cmd_valid,
         to_send_empty(),
         ref_state
         ));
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
