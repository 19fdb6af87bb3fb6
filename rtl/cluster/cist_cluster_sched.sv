// ============================================================================
// cist_cluster_sched.sv : buffer states, bind counts and run scheduling
// ============================================================================

module cist_cluster_sched
  import cist_pkg::*;
  import cist_cluster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ring events
    input  logic                               start_i,
    input  img_start_t                         start_info_i,
    output logic                               start_accept_o,
    input  logic                               need_i,
    input  logic       [CORES_PER_CLUSTER-1:0] need_bits_i,
    input  logic                               hdr_we_i,
    input  logic       [                  1:0] hdr_sel_i,
    input  logic       [                 63:0] hdr_word_i,
    input  logic                               end_i,
    input  logic                               end_good_i,
    input  logic                               cmd_i,
    input  cmd_t                               cmd_info_i,

    // Core slots
    input  logic     [CORES_PER_CLUSTER-1:0] bind_i,
    input  logic     [CORES_PER_CLUSTER-1:0] unbind_i,
    input  logic     [CORES_PER_CLUSTER-1:0] bound_buf_i,
    input  logic     [CORES_PER_CLUSTER-1:0] verdict_i,
    input  logic     [CORES_PER_CLUSTER-1:0] pass_i,
    input  logic     [           SNIP_W-1:0] pass_snippet_i[CORES_PER_CLUSTER],
    input  logic     [          EPOCH_W-1:0] pass_epoch_i  [CORES_PER_CLUSTER],
    input  logic     [CORES_PER_CLUSTER-1:0] blocked_i,
    input  logic     [CORES_PER_CLUSTER-1:0] busy_i,
    output logic     [CORES_PER_CLUSTER-1:0] want_o,
    output logic                             active_buf_o,
    output run_hdr_t                         hdr_o         [CORES_PER_CLUSTER],

    // Buffers and status
    output logic fill_buf_o,
    output logic standby_free_o,
    output logic idle_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  buf_state_e                         state_q         [         NUM_BUFS];
  buf_state_e                         state_d         [         NUM_BUFS];
  logic       [          COUNT_W-1:0] count_q         [         NUM_BUFS];
  logic       [          COUNT_W-1:0] count_d         [         NUM_BUFS];
  run_hdr_t                           hdr_q           [         NUM_BUFS];
  logic       [CORES_PER_CLUSTER-1:0] need_q          [         NUM_BUFS];
  logic       [CORES_PER_CLUSTER-1:0] pass_hit        [         NUM_BUFS];
  logic       [CORES_PER_CLUSTER-1:0] passed_valid_q;
  logic       [           SNIP_W-1:0] passed_snippet_q[CORES_PER_CLUSTER];
  logic       [          EPOCH_W-1:0] passed_epoch_q  [CORES_PER_CLUSTER];
  logic       [CORES_PER_CLUSTER-1:0] passed_hit;
  hdr_word0_t                         word0;
  hdr_word1_t                         word1;
  logic                               unused_fields;

  logic                               active_q;
  logic                               active_d;
  logic                               standby;
  logic                               rotate;
  logic                               close;
  logic                               reopen;
  logic                               bind_any;
  logic       [          COUNT_W-1:0] binds;
  logic       [          COUNT_W-1:0] unbinds         [         NUM_BUFS];

  logic                               open_q;
  logic                               open_d;
  logic       [          EPOCH_W-1:0] open_tag_q;
  logic       [          EPOCH_W-1:0] open_tag_d;
  logic       [CORES_PER_CLUSTER-1:0] given_q;
  logic       [CORES_PER_CLUSTER-1:0] given_d;
  logic       [CORES_PER_CLUSTER-1:0] given_set;
  logic                               runnable_d;
  logic       [CORES_PER_CLUSTER-1:0] want_q;
  logic                               standby_free_q;
  logic                               idle_q;

  // ==========================================================================
  // Image reception
  // ==========================================================================

  assign standby = ~active_q;
  assign start_accept_o = (state_q[standby] == BUF_FREE) && (count_q[standby] == '0);

  assign word0 = hdr_word0_t'(hdr_word_i);
  assign word1 = hdr_word1_t'(hdr_word_i);

  // Reserved fields and the informational snippet number are not kept
  assign unused_fields = ^{start_info_i.reserved, start_info_i.reserved_tag, word0.reserved,
                           word0.snippet, word1.reserved_hi, word1.reserved_lo,
                           cmd_info_i.reserved, cmd_info_i.reserved_core, cmd_info_i.core};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        hdr_q[b]  <= '0;
        need_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        need_q[b] <= need_q[b] & ~pass_hit[b];
      end

      if (start_i && start_accept_o) begin
        hdr_q[standby].snippet <= start_info_i.snippet;
        hdr_q[standby].epoch   <= start_info_i.epoch;
        hdr_q[standby].img_len <= start_info_i.length;
        need_q[standby]        <= '0;
      end

      if (need_i) begin
        need_q[standby] <= need_bits_i & ~passed_hit & ~pass_hit[standby];
      end

      if (hdr_we_i) begin
        unique case (hdr_sel_i)
          2'd0: begin
            hdr_q[standby].entry_off <= word0.entry_off;
            hdr_q[standby].tmpl_off  <= word0.tmpl_off;
            hdr_q[standby].tmpl_len  <= word0.tmpl_len;
          end
          2'd1: begin
            hdr_q[standby].retire_count <= word1.retire_count;
            hdr_q[standby].cycle_limit  <= word1.cycle_limit;
          end
          2'd2: begin
            hdr_q[standby].golden <= hdr_word_i;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Own passes
  // ==========================================================================

  // Verdicts can still be on the ring when the sequencer reads a need mask.
  // A pass clears the core's need bit of a buffer with the same snippet and
  // tag, and the last pass of each core masks a need flit that comes later.
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
        pass_hit[b][j] = pass_i[j] && (pass_snippet_i[j] == hdr_q[b].snippet)
                      && (pass_epoch_i[j] == hdr_q[b].epoch);
      end
    end
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      passed_hit[j] = passed_valid_q[j] && (passed_snippet_q[j] == hdr_q[standby].snippet)
                   && (passed_epoch_q[j] == hdr_q[standby].epoch);
    end
  end

  // An epoch open forgets the passes, even one in the same cycle, because the
  // 4-bit tag wraps and a pass in that cycle belongs to the old epoch.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      passed_valid_q <= '0;
      for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
        passed_snippet_q[j] <= '0;
        passed_epoch_q[j]   <= '0;
      end
    end else begin
      for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
        if (reopen) begin
          passed_valid_q[j] <= 1'b0;
        end else if (pass_i[j]) begin
          passed_valid_q[j] <= 1'b1;
        end
        if (pass_i[j]) begin
          passed_snippet_q[j] <= pass_snippet_i[j];
          passed_epoch_q[j]   <= pass_epoch_i[j];
        end
      end
    end
  end

  // ==========================================================================
  // Bind counts
  // ==========================================================================

  // Binds count on the active buffer, unbinds on the bound one
  always_comb begin
    binds = '0;
    for (int b = 0; b < NUM_BUFS; b++) begin
      unbinds[b] = '0;
    end
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      binds = binds + COUNT_W'(bind_i[j]);
      for (int b = 0; b < NUM_BUFS; b++) begin
        unbinds[b] = unbinds[b] + COUNT_W'(unbind_i[j] && (bound_buf_i[j] == 1'(b)));
      end
    end
  end

  assign bind_any = bind_i != '0;

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      count_d[b] = count_q[b] + ((active_q == 1'(b)) ? binds : '0) - unbinds[b];
    end
  end

  // ==========================================================================
  // Buffer states
  // ==========================================================================

  assign rotate   = cmd_i && (cmd_info_i.op == CMD_ROTATE) && (state_q[standby] == BUF_READY);

  // An image is run only in the epoch that streamed it, and the 4-bit tag of
  // a later epoch can match its own. The close therefore retires the active
  // image and frees a ready one. An image that ends after an early close
  // still holds the old tag and is freed by the next open.
  assign close    = cmd_i && (cmd_info_i.op == CMD_EPOCH_CLOSE);
  assign reopen   = cmd_i && (cmd_info_i.op == CMD_EPOCH_OPEN);
  assign active_d = rotate ? standby : active_q;

  // A bind in the rotate or close cycle still lands on the active buffer, so
  // it counts towards RETIRING.
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      state_d[b] = state_q[b];
      unique case (state_q[b])
        BUF_FREE: begin
          if (start_i && start_accept_o && (standby == 1'(b))) begin
            state_d[b] = BUF_FILLING;
          end
        end
        BUF_FILLING: begin
          if (end_i) begin
            state_d[b] = end_good_i ? BUF_READY : BUF_FREE;
          end
        end
        BUF_READY: begin
          if (rotate) begin
            state_d[b] = BUF_ACTIVE;
          end else if (close || (reopen && (hdr_q[b].epoch != cmd_info_i.epoch))) begin
            state_d[b] = BUF_FREE;
          end
        end
        BUF_ACTIVE: begin
          if (rotate || close) begin
            state_d[b] = ((count_q[b] != '0) || bind_any) ? BUF_RETIRING : BUF_FREE;
          end
        end
        BUF_RETIRING: begin
          if (count_q[b] == '0) begin
            state_d[b] = BUF_FREE;
          end
        end
        default: begin
          state_d[b] = BUF_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b1;
      for (int b = 0; b < NUM_BUFS; b++) begin
        state_q[b] <= BUF_FREE;
        count_q[b] <= '0;
      end
    end else begin
      active_q <= active_d;
      for (int b = 0; b < NUM_BUFS; b++) begin
        state_q[b] <= state_d[b];
        count_q[b] <= count_d[b];
      end
    end
  end

  // ==========================================================================
  // Epoch and window
  // ==========================================================================

  always_comb begin
    open_d     = open_q;
    open_tag_d = open_tag_q;
    if (cmd_i && (cmd_info_i.op == CMD_EPOCH_OPEN)) begin
      open_d     = 1'b1;
      open_tag_d = cmd_info_i.epoch;
    end else if (cmd_i && (cmd_info_i.op == CMD_EPOCH_CLOSE)) begin
      open_d = 1'b0;
    end
  end

  always_comb begin
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      given_set[j] = verdict_i[j] && (bound_buf_i[j] == active_q)
                  && (state_q[active_q] == BUF_ACTIVE);
    end
  end

  assign given_d = rotate ? '0 : (given_q | given_set);

  // ==========================================================================
  // Want
  // ==========================================================================

  // Want is built from next-state values so that it always agrees with
  // active_buf in the same cycle.
  assign runnable_d = open_d && (state_d[active_d] == BUF_ACTIVE)
                   && (hdr_q[active_d].epoch == open_tag_d);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      open_tag_q <= '0;
      given_q    <= '0;
      want_q     <= '0;
    end else begin
      open_q     <= open_d;
      open_tag_q <= open_tag_d;
      given_q    <= given_d;
      want_q     <= runnable_d ? (need_q[active_d] & ~given_d & ~blocked_i) : '0;
    end
  end

  assign want_o       = want_q;
  assign active_buf_o = active_q;

  always_comb begin
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      hdr_o[j] = hdr_q[bound_buf_i[j]];
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      standby_free_q <= 1'b0;
      idle_q         <= 1'b0;
    end else begin
      standby_free_q <= (state_d[~active_d] == BUF_FREE) && (count_d[~active_d] == '0);
      idle_q         <= (count_d[0] == '0) && (count_d[1] == '0) && (busy_i == '0);
    end
  end

  assign fill_buf_o     = standby;
  assign standby_free_o = standby_free_q;
  assign idle_o         = idle_q;

endmodule
