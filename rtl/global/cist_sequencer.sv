// ============================================================================
// cist_sequencer.sv : epochs, windows and image selection
// ============================================================================

module cist_sequencer
  import cist_pkg::*;
#(
    parameter int NUM_CLUSTERS = 16,
    localparam int NUM_CORES = NUM_CLUSTERS * CORES_PER_CLUSTER
) (
    input logic               clk_i,
    input logic               rst_ni,
          cist_ctl_if.seq     ctl,
          cist_desc_if.seq    desc,
          cist_fetch_if.seq   fetch,
          cist_ringctl_if.seq ring,
          cist_fm_if.seq      fm,
          cist_clstat_if.seq  clstat[NUM_CLUSTERS]
);

  localparam int CMD_CNT_W = 6;
  localparam int SETTLE_W = 3;
  localparam int SETTLE_CYCLES = 4;
  localparam int ROT_LEN_W = SNIP_W + 1;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_OPEN_FM,
    ST_OPEN_CMD,
    ST_SELECT,
    ST_ROT_READ,
    ST_READ,
    ST_EVAL,
    ST_DECIDE,
    ST_WAIT_FREE,
    ST_REFRESH,
    ST_STREAM,
    ST_STATUS,
    ST_AFTER,
    ST_READY,
    ST_ROTATE,
    ST_CLOSE_CMD,
    ST_CLOSE_SETTLE,
    ST_CLOSE_IDLE,
    ST_CLOSE_FM
  } seq_state_e;

  typedef enum logic [1:0] {
    CLOSE_SOFTWARE,
    CLOSE_DEADLINE,
    CLOSE_COMPLETE
  } close_reason_e;

  seq_state_e                    state_q;
  logic       [     EPOCH_W-1:0] tag_q;

  // ==========================================================================
  // Cluster status
  // ==========================================================================

  // Reports cross the whole chip, so they are registered here before use.
  logic       [NUM_CLUSTERS-1:0] free_raw;
  logic       [NUM_CLUSTERS-1:0] idle_raw;
  logic       [   NUM_CORES-1:0] quar_raw;
  logic                          all_free_q;
  logic                          all_idle_q;
  logic       [   NUM_CORES-1:0] quar_q;

  for (genvar k = 0; k < NUM_CLUSTERS; k++) begin : g_clstat
    assign free_raw[k]                                      = clstat[k].standby_free;
    assign idle_raw[k]                                      = clstat[k].idle;
    assign quar_raw[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER] = clstat[k].quarantined;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      all_free_q <= 1'b0;
      all_idle_q <= 1'b0;
      quar_q     <= '0;
    end else begin
      all_free_q <= &free_raw;
      all_idle_q <= (&idle_raw) && ring.up_idle && fm.idle;
      quar_q     <= quar_raw;
    end
  end

  // ==========================================================================
  // Command slot
  // ==========================================================================

  // Sequencer commands go ahead of software commands. Every sequencer command
  // is tracked around the ring, and free reports count again only SETTLE_CYCLES
  // after it came back, counted on the registered reports above.
  logic                    int_req;
  cmd_op_e                 int_op;
  logic                    int_load;
  logic                    sw_load;
  logic                    slot_free;
  logic                    cmd_valid_q;
  logic                    cmd_sw_q;
  cmd_t                    cmd_q;
  logic                    sw_pend_q;
  cmd_op_e                 sw_op_q;
  logic    [CORE_ID_W-1:0] sw_core_q;
  logic                    sw_pulse;
  cmd_op_e                 sw_op_in;

  assign slot_free = !cmd_valid_q || ring.cmd_ready;
  assign int_load  = int_req && slot_free;
  assign sw_load   = !int_req && sw_pend_q && slot_free;
  assign sw_pulse  = ctl.quar_set || ctl.quar_clr || ctl.suspect_clr;

  always_comb begin
    if (ctl.quar_set) begin
      sw_op_in = CMD_QUAR_SET;
    end else if (ctl.quar_clr) begin
      sw_op_in = CMD_QUAR_CLR;
    end else begin
      sw_op_in = CMD_SUSPECT_CLR;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sw_pend_q <= 1'b0;
      sw_op_q   <= CMD_NOP;
      sw_core_q <= '0;
    end else if (sw_pulse) begin
      sw_pend_q <= 1'b1;
      sw_op_q   <= sw_op_in;
      sw_core_q <= ctl.cmd_core;
    end else if (sw_load) begin
      sw_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_sw_q    <= 1'b0;
      cmd_q       <= '0;
    end else if (int_load) begin
      cmd_valid_q <= 1'b1;
      cmd_sw_q    <= 1'b0;
      cmd_q       <= '0;
      cmd_q.op    <= int_op;
      cmd_q.epoch <= tag_q;
    end else if (sw_load) begin
      cmd_valid_q <= 1'b1;
      cmd_sw_q    <= 1'b1;
      cmd_q       <= '0;
      cmd_q.op    <= sw_op_q;
      cmd_q.core  <= sw_core_q;
      cmd_q.epoch <= tag_q;
    end else if (ring.cmd_ready) begin
      cmd_valid_q <= 1'b0;
      cmd_sw_q    <= 1'b0;
    end
  end

  // Busy is taken from flops alone, so that the register file can gate its
  // pulses with it without a loop.
  assign ring.cmd_valid = cmd_valid_q;
  assign ring.cmd       = cmd_q;
  assign ctl.cmd_busy   = sw_pend_q || (cmd_valid_q && cmd_sw_q);

  // ==========================================================================
  // Command tracking
  // ==========================================================================

  logic [CMD_CNT_W-1:0] cmd_out_q;
  logic [CMD_CNT_W-1:0] cmd_out_next;
  logic [CMD_CNT_W-1:0] track_left_q;
  logic [ SETTLE_W-1:0] settle_q;
  logic                 free_ok;

  assign cmd_out_next = cmd_out_q + CMD_CNT_W'(int_load || sw_load) - CMD_CNT_W'(ring.cmd_back);
  assign free_ok      = (track_left_q == '0) && (settle_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_out_q    <= '0;
      track_left_q <= '0;
      settle_q     <= '0;
    end else begin
      cmd_out_q <= cmd_out_next;
      if (int_load) begin
        track_left_q <= cmd_out_next;
      end else if (ring.cmd_back && (track_left_q != '0)) begin
        track_left_q <= track_left_q - CMD_CNT_W'(1);
        if (track_left_q == CMD_CNT_W'(1)) begin
          settle_q <= SETTLE_W'(SETTLE_CYCLES);
        end
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
    end
  end

  // ==========================================================================
  // Epoch and window timers
  // ==========================================================================

  logic        epoch_open_q;
  logic        timer_load;
  logic        cycles_clear;
  logic [31:0] window_q;
  logic [31:0] epoch_cycles_q;
  logic        deadline_hit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      window_q       <= '0;
      epoch_cycles_q <= '0;
      deadline_hit_q <= 1'b0;
    end else begin
      if (timer_load) begin
        window_q <= ctl.window_len;
      end else if (window_q != '0) begin
        window_q <= window_q - 32'd1;
      end

      if (cycles_clear) begin
        epoch_cycles_q <= '0;
      end else if (epoch_open_q && (epoch_cycles_q != '1)) begin
        epoch_cycles_q <= epoch_cycles_q + 32'd1;
      end

      deadline_hit_q <= !cycles_clear && (ctl.epoch_deadline != '0) &&
                        (epoch_cycles_q >= ctl.epoch_deadline);
    end
  end

  // ==========================================================================
  // Close requests
  // ==========================================================================

  logic          in_run;
  logic          close_req_q;
  close_reason_e reason_q;
  logic          complete;

  assign in_run = epoch_open_q &&
      !(state_q inside {ST_IDLE, ST_CLOSE_CMD, ST_CLOSE_SETTLE, ST_CLOSE_IDLE, ST_CLOSE_FM});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      close_req_q <= 1'b0;
      reason_q    <= CLOSE_SOFTWARE;
    end else if (state_q == ST_IDLE) begin
      close_req_q <= 1'b0;
      reason_q    <= CLOSE_SOFTWARE;
    end else if (in_run && !close_req_q) begin
      if (deadline_hit_q) begin
        close_req_q <= 1'b1;
        reason_q    <= CLOSE_DEADLINE;
      end else if (ctl.epoch_close || !ctl.test_en) begin
        close_req_q <= 1'b1;
        reason_q    <= CLOSE_SOFTWARE;
      end else if (complete) begin
        close_req_q <= 1'b1;
        reason_q    <= CLOSE_COMPLETE;
      end
    end
  end

  // ==========================================================================
  // Candidate
  // ==========================================================================

  logic                         rot_last;
  logic         [   SNIP_W-1:0] rot_ptr_q;
  logic         [ROT_LEN_W-1:0] skip_q;
  logic         [   SNIP_W-1:0] cand_q;
  logic                         from_retry_q;
  logic                         first_image_q;
  logic                         desc_req_q;
  logic                         desc_write_q;
  logic                         desc_wait_q;
  logic                         desc_have_q;
  logic                         need_req_q;
  logic                         need_wait_q;
  logic                         need_have_q;
  desc_t                        desc_q;
  logic         [NUM_CORES-1:0] passed_q;
  logic         [NUM_CORES-1:0] need_q;
  logic                         usable_q;
  logic                         qualify;

  // Stream state, used by the status write below
  logic                         fetch_valid_q;
  logic                         img_valid_q;
  logic                         done_seen_q;
  logic                         end_seen_q;
  logic                         end_good_q;
  desc_status_e                 done_status_q;
  logic                         abandoned_q;
  logic                         image_good_q;
  logic                         stream_done;
  logic                         status_changed;
  img_start_t                   img_start;

  assign rot_last = (ROT_LEN_W'(rot_ptr_q) + ROT_LEN_W'(1)) >= ctl.rot_len;
  assign qualify = usable_q && (need_q != '0);

  // The wait for free buffers can outlast many runs of the previous window,
  // so the passed row is read again just before the stream.
  logic [NUM_CORES-1:0] fresh_need;
  logic                 refresh_empty;

  assign fresh_need    = ~passed_q & ~quar_q;
  assign refresh_empty = (state_q == ST_REFRESH) && need_have_q && (fresh_need == '0);
  assign complete = (state_q == ST_DECIDE) && !qualify && !from_retry_q && !fm.retry_valid &&
                    ((skip_q + ROT_LEN_W'(1)) >= ctl.rot_len);

  assign ctl.rot_index = rot_ptr_q;

  // Descriptor and passed row, fetched together
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_req_q   <= 1'b0;
      desc_write_q <= 1'b0;
      desc_wait_q  <= 1'b0;
      desc_have_q  <= 1'b0;
      need_req_q   <= 1'b0;
      need_wait_q  <= 1'b0;
      need_have_q  <= 1'b0;
      desc_q       <= '0;
      passed_q     <= '0;
    end else begin
      if (desc.gnt) begin
        desc_req_q  <= 1'b0;
        desc_wait_q <= !desc_write_q;
      end else if (desc.rvalid) begin
        desc_wait_q <= 1'b0;
      end
      if (desc.rvalid && desc_wait_q) begin
        desc_have_q <= 1'b1;
        desc_q      <= desc.rdata;
      end

      if (fm.need_gnt) begin
        need_req_q  <= 1'b0;
        need_wait_q <= 1'b1;
      end else if (fm.need_rvalid) begin
        need_wait_q <= 1'b0;
      end
      if (fm.need_rvalid && need_wait_q) begin
        need_have_q <= 1'b1;
        passed_q    <= fm.need_passed[NUM_CORES-1:0];
      end

      // Read the passed row again once the buffers are free
      if ((state_q == ST_WAIT_FREE) && !close_req_q && free_ok && all_free_q) begin
        need_req_q  <= 1'b1;
        need_have_q <= 1'b0;
      end

      // Start a read pair for a new candidate
      if ((state_q == ST_ROT_READ) || ((state_q == ST_SELECT) && !close_req_q && fm.retry_valid)) begin
        desc_req_q   <= 1'b1;
        desc_write_q <= 1'b0;
        desc_have_q  <= 1'b0;
        need_req_q   <= 1'b1;
        need_have_q  <= 1'b0;
      end

      // Status write after a stream
      if ((state_q == ST_STREAM) && stream_done && status_changed) begin
        desc_req_q   <= 1'b1;
        desc_write_q <= 1'b1;
      end
    end
  end

  assign desc.req        = desc_req_q;
  assign desc.write      = desc_write_q;
  assign desc.index      = cand_q;
  assign desc.wstatus    = done_status_q;
  assign fm.need_req     = need_req_q;
  assign fm.need_snippet = cand_q;

  // ==========================================================================
  // Stream
  // ==========================================================================

  assign stream_done     = !fetch_valid_q && !img_valid_q && done_seen_q && end_seen_q;
  assign status_changed  = (done_status_q != desc_q.status);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      img_valid_q   <= 1'b0;
      done_seen_q   <= 1'b0;
      end_seen_q    <= 1'b0;
      end_good_q    <= 1'b0;
      done_status_q <= DESC_NEW;
      abandoned_q   <= 1'b0;
      image_good_q  <= 1'b0;
    end else if ((state_q == ST_REFRESH) && !close_req_q && need_have_q && (fresh_need != '0)) begin
      fetch_valid_q <= 1'b1;
      img_valid_q   <= 1'b1;
      done_seen_q   <= 1'b0;
      end_seen_q    <= 1'b0;
      abandoned_q   <= 1'b0;
    end else begin
      if (fetch.start_ready) begin
        fetch_valid_q <= 1'b0;
      end
      if (ring.img_ready) begin
        img_valid_q <= 1'b0;
      end
      if (fetch.done_valid) begin
        done_seen_q   <= 1'b1;
        done_status_q <= fetch.done_status;
        abandoned_q   <= fetch.done_abandoned;
      end
      if (ring.img_end_sent) begin
        end_seen_q <= 1'b1;
        end_good_q <= ring.img_end_good;
      end
      if ((state_q == ST_STREAM) && stream_done) begin
        image_good_q <= (done_status_q == DESC_GOOD) && end_good_q;
      end
    end
  end

  always_comb begin
    img_start         = '0;
    img_start.snippet = cand_q;
    img_start.epoch   = tag_q;
    img_start.length  = desc_q.length;
  end

  // A wrapper image may never come, so a close abandons it
  assign fetch.start_valid  = fetch_valid_q;
  assign fetch.desc         = desc_q;
  assign fetch.from_wrapper = ctl.img_src;
  assign fetch.abandon      = close_req_q;
  assign ring.img_valid     = img_valid_q;
  assign ring.img_start     = img_start;
  assign ring.img_need      = MAX_CORES'(need_q);

  // ==========================================================================
  // Retry queue pops
  // ==========================================================================

  logic drop_retry;
  logic take_retry;

  assign drop_retry = from_retry_q && (((state_q == ST_DECIDE) && !qualify) ||
                                       refresh_empty ||
                                       ((state_q == ST_AFTER) && !image_good_q && !abandoned_q));
  assign take_retry = from_retry_q && (state_q == ST_ROTATE) && int_load;

  assign fm.retry_pop = drop_retry || take_retry;
  assign fm.retry_drop = drop_retry;

  // ==========================================================================
  // Sequencer state
  // ==========================================================================

  logic [      31:0] epoch_count_q;
  logic [SNIP_W-1:0] cur_snippet_q;
  logic              cur_valid_q;
  logic              fm_open_q;
  logic              fm_close_q;
  logic [ IRQ_W-1:0] irq_q;
  logic              open_trigger;
  logic              close_early;
  logic              close_sent_q;

  assign open_trigger = ctl.test_en && (ctl.epoch_open || ctl.epoch_auto);

  // A close that comes while an image is streaming is broadcast at once, so
  // no run starts after it. The stream still ends, and the clusters drop its
  // ready image at the next open.
  assign close_early = close_req_q && !close_sent_q
                    && (state_q inside {ST_STREAM, ST_STATUS, ST_AFTER});

  always_comb begin
    int_req = 1'b0;
    int_op  = CMD_NOP;
    unique case (state_q)
      ST_OPEN_CMD: begin
        int_req = 1'b1;
        int_op  = CMD_EPOCH_OPEN;
      end
      ST_ROTATE: begin
        int_req = 1'b1;
        int_op  = CMD_ROTATE;
      end
      ST_CLOSE_CMD: begin
        int_req = !close_sent_q;
        int_op  = CMD_EPOCH_CLOSE;
      end
      default: begin
        int_req = close_early;
        int_op  = close_early ? CMD_EPOCH_CLOSE : CMD_NOP;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q == ST_IDLE)) begin
      close_sent_q <= 1'b0;
    end else if (close_early && int_load) begin
      close_sent_q <= 1'b1;
    end
  end

  assign timer_load   = (state_q == ST_ROTATE) && int_load;
  assign cycles_clear = (state_q == ST_IDLE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      epoch_open_q  <= 1'b0;
      tag_q         <= '0;
      epoch_count_q <= '0;
      rot_ptr_q     <= '0;
      skip_q        <= '0;
      cand_q        <= '0;
      from_retry_q  <= 1'b0;
      first_image_q <= 1'b0;
      need_q        <= '0;
      usable_q      <= 1'b0;
      cur_snippet_q <= '0;
      cur_valid_q   <= 1'b0;
      fm_open_q     <= 1'b0;
      fm_close_q    <= 1'b0;
      irq_q         <= '0;
    end else begin
      fm_open_q  <= 1'b0;
      fm_close_q <= 1'b0;
      irq_q      <= '0;

      unique case (state_q)
        // Open
        ST_IDLE: begin
          if (open_trigger) begin
            epoch_open_q  <= 1'b1;
            tag_q         <= tag_q + EPOCH_W'(1);
            epoch_count_q <= epoch_count_q + 32'd1;
            fm_open_q     <= 1'b1;
            state_q       <= ST_OPEN_FM;
          end
        end

        ST_OPEN_FM: begin
          if (fm.open_done) begin
            state_q <= ST_OPEN_CMD;
          end
        end

        ST_OPEN_CMD: begin
          if (int_load) begin
            rot_ptr_q     <= '0;
            skip_q        <= '0;
            first_image_q <= 1'b1;
            state_q       <= ST_SELECT;
          end
        end

        // Candidate selection
        ST_SELECT: begin
          if (close_req_q) begin
            state_q <= ST_CLOSE_CMD;
          end else if (fm.retry_valid) begin
            cand_q       <= fm.retry_snippet;
            from_retry_q <= 1'b1;
            state_q      <= ST_READ;
          end else begin
            from_retry_q <= 1'b0;
            state_q      <= ST_ROT_READ;
          end
        end

        ST_ROT_READ: begin
          cand_q  <= ctl.rot_entry;
          state_q <= ST_READ;
        end

        ST_READ: begin
          if (desc_have_q && need_have_q) begin
            state_q <= ST_EVAL;
          end
        end

        ST_EVAL: begin
          need_q <= ~passed_q & ~quar_q;
          usable_q <= desc_q.enable && ((desc_q.status == DESC_NEW) ||
                                        (desc_q.status == DESC_GOOD));
          state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          if (!from_retry_q) begin
            rot_ptr_q <= rot_last ? '0 : rot_ptr_q + SNIP_W'(1);
          end
          if (qualify) begin
            skip_q  <= '0;
            state_q <= ST_WAIT_FREE;
          end else if (from_retry_q) begin
            state_q <= ST_SELECT;
          end else if (complete) begin
            state_q <= ST_CLOSE_CMD;
          end else begin
            skip_q  <= skip_q + ROT_LEN_W'(1);
            state_q <= ST_SELECT;
          end
        end

        // Image stream
        ST_WAIT_FREE: begin
          if (close_req_q) begin
            state_q <= ST_CLOSE_CMD;
          end else if (free_ok && all_free_q) begin
            state_q <= ST_REFRESH;
          end
        end

        ST_REFRESH: begin
          if (close_req_q) begin
            state_q <= ST_CLOSE_CMD;
          end else if (need_have_q) begin
            need_q  <= fresh_need;
            state_q <= (fresh_need == '0) ? ST_SELECT : ST_STREAM;
          end
        end

        ST_STREAM: begin
          if (stream_done) begin
            state_q <= ST_STATUS;
          end
        end

        ST_STATUS: begin
          if (!desc_req_q || desc.gnt) begin
            state_q <= ST_AFTER;
          end
        end

        ST_AFTER: begin
          if (image_good_q) begin
            state_q <= ST_READY;
          end else begin
            irq_q[IRQ_IMAGE_BAD] <= !abandoned_q;
            state_q              <= close_req_q ? ST_CLOSE_CMD : ST_SELECT;
          end
        end

        // Rotation
        ST_READY: begin
          if (close_req_q) begin
            state_q <= ST_CLOSE_CMD;
          end else if (first_image_q || (window_q == '0)) begin
            state_q <= ST_ROTATE;
          end
        end

        ST_ROTATE: begin
          if (int_load) begin
            cur_snippet_q <= cand_q;
            cur_valid_q   <= 1'b1;
            first_image_q <= 1'b0;
            state_q       <= ST_SELECT;
          end
        end

        // Close
        ST_CLOSE_CMD: begin
          if (int_load || close_sent_q) begin
            cur_valid_q <= 1'b0;
            state_q     <= ST_CLOSE_SETTLE;
          end
        end

        ST_CLOSE_SETTLE: begin
          if (free_ok) begin
            state_q <= ST_CLOSE_IDLE;
          end
        end

        ST_CLOSE_IDLE: begin
          if (all_idle_q) begin
            fm_close_q <= 1'b1;
            state_q    <= ST_CLOSE_FM;
          end
        end

        ST_CLOSE_FM: begin
          if (fm.close_done) begin
            irq_q[IRQ_EPOCH_DONE]   <= (reason_q == CLOSE_COMPLETE);
            irq_q[IRQ_EPOCH_MISSED] <= (reason_q == CLOSE_DEADLINE);
            epoch_open_q            <= 1'b0;
            state_q                 <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  assign fm.epoch_open     = fm_open_q;
  assign fm.epoch_close    = fm_close_q;
  assign fm.epoch_tag      = tag_q;

  assign ctl.epoch_is_open = epoch_open_q;
  assign ctl.epoch_tag     = tag_q;
  assign ctl.epoch_count   = epoch_count_q;
  assign ctl.cur_snippet   = cur_snippet_q;
  assign ctl.cur_valid     = cur_valid_q;
  assign ctl.busy          = (state_q != ST_IDLE);
  assign ctl.irq_set       = irq_q;

  // Rows are read at full width, and the map state is followed through
  // open_done and close_done rather than through accepting.
  logic unused_fm;
  assign unused_fm = ^{fm.need_passed, fm.accepting};

endmodule
