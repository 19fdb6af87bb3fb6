// ============================================================================
// cist_fault_mgr.sv : verdict intake, pass maps, retries and log
// ============================================================================

module cist_fault_mgr
  import cist_pkg::*;
#(
    parameter int NUM_CLUSTERS = 16,
    localparam int NUM_CORES = NUM_CLUSTERS * CORES_PER_CLUSTER
) (
    input logic               clk_i,
    input logic               rst_ni,
          cist_verdict_if.dst verdict,
          cist_fm_if.fm       fm,
          cist_log_if.fm      log
);

  localparam int OVERFLOW_W = 16;

  // ==========================================================================
  // Epoch control
  // ==========================================================================

  logic               clearing;
  logic               clear_done;
  logic               clear_start;
  logic               swap;
  logic               open_pending_q;
  logic               open_clear_q;
  logic               close_pending_q;
  logic               accepting_q;
  logic [EPOCH_W-1:0] tag_q;
  logic               open_done_q;
  logic               close_done_q;
  logic               s1_valid_q;

  // A clear starts only once the update stage is empty, because the clear
  // takes the current map's port from it.
  assign clear_start = open_pending_q && !clearing && !s1_valid_q;
  assign swap        = close_pending_q && !s1_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_pending_q  <= 1'b0;
      open_clear_q    <= 1'b0;
      close_pending_q <= 1'b0;
      accepting_q     <= 1'b0;
      tag_q           <= '0;
      open_done_q     <= 1'b0;
      close_done_q    <= 1'b0;
    end else begin
      open_done_q  <= 1'b0;
      close_done_q <= 1'b0;

      if (fm.epoch_open) begin
        open_pending_q <= 1'b1;
        tag_q          <= fm.epoch_tag;
      end else if (clear_start) begin
        open_pending_q <= 1'b0;
        open_clear_q   <= 1'b1;
      end

      if (open_clear_q && clear_done) begin
        open_clear_q <= 1'b0;
        accepting_q  <= 1'b1;
        open_done_q  <= 1'b1;
      end

      if (fm.epoch_close) begin
        close_pending_q <= 1'b1;
        accepting_q     <= 1'b0;
      end else if (swap) begin
        close_pending_q <= 1'b0;
        close_done_q    <= 1'b1;
      end
    end
  end

  assign fm.open_done  = open_done_q;
  assign fm.close_done = close_done_q;
  assign fm.accepting  = accepting_q;

  // ==========================================================================
  // Verdict intake
  // ==========================================================================

  // One verdict is taken per cycle, except that a verdict whose update is in
  // the second stage holds the next one for a cycle. The next read of the
  // same row then sees the write, so no forwarding is needed.
  logic                     intake_ready;
  logic                     take;
  logic                     take_keep;
  logic                     take_update;
  logic                     core_present;
  logic     [CORE_ID_W-1:0] in_core;
  logic     [   SNIP_W-1:0] in_snippet;
  logic     [  EPOCH_W-1:0] in_epoch;
  class_e                   in_class;
  logic                     s1_keep_q;
  logic                     s1_update_q;
  verdict_t                 s1_verdict_q;
  logic     [NUM_CORES-1:0] s1_bit;
  logic     [NUM_CORES-1:0] row;
  logic                     row_write;

  assign in_core = verdict.verdict.meta.core;
  assign in_snippet = verdict.verdict.meta.snippet;
  assign in_epoch = verdict.verdict.meta.epoch;
  assign in_class = verdict.verdict.meta.vclass;
  assign intake_ready = !clearing && !open_pending_q && !close_pending_q &&
                        !(s1_valid_q && s1_update_q);
  assign take = verdict.valid && intake_ready;
  assign take_keep = accepting_q && (in_epoch == tag_q);
  assign core_present = ({1'b0, in_core} < (CORE_ID_W + 1)'(NUM_CORES));
  assign take_update  = take_keep && core_present &&
                        ((in_class == CLASS_PASS) || (in_class == CLASS_TRANSIENT));

  assign verdict.ready = intake_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_keep_q    <= 1'b0;
      s1_update_q  <= 1'b0;
      s1_verdict_q <= '0;
    end else begin
      s1_valid_q  <= take;
      s1_keep_q   <= take && take_keep;
      s1_update_q <= take && take_update;
      if (take) begin
        s1_verdict_q <= verdict.verdict;
      end
    end
  end

  // Set the core's bit only if it is clear
  assign s1_bit    = NUM_CORES'(1) << s1_verdict_q.meta.core;
  assign row_write = s1_update_q && ((row & s1_bit) == '0);

  cist_fault_mgr_map #(
      .NUM_CORES(NUM_CORES)
  ) u_map (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_start_i   (clear_start),
      .swap_i          (swap),
      .clearing_o      (clearing),
      .clear_done_o    (clear_done),
      .upd_read_i      (take && take_update),
      .upd_read_addr_i (in_snippet),
      .upd_write_i     (row_write),
      .upd_write_addr_i(s1_verdict_q.meta.snippet),
      .upd_wdata_i     (row | s1_bit),
      .upd_rdata_o     (row),
      .need_req_i      (fm.need_req),
      .need_addr_i     (fm.need_snippet),
      .need_gnt_o      (fm.need_gnt),
      .need_rvalid_o   (fm.need_rvalid),
      .need_rdata_o    (fm.need_passed),
      .pass_req_i      (log.pass_req),
      .pass_prev_i     (log.pass_prev),
      .pass_addr_i     (log.pass_snippet),
      .pass_gnt_o      (log.pass_gnt),
      .pass_rvalid_o   (log.pass_rvalid),
      .pass_rdata_o    (log.pass_rdata)
  );

  assign fm.idle = !clearing && !open_pending_q && !close_pending_q && !s1_valid_q &&
                   !verdict.valid;

  // ==========================================================================
  // Retry queue
  // ==========================================================================

  // A snippet popped in the same cycle counts as no longer queued, so a new
  // first failure of it is queued again.
  logic [          LIB_ENTRIES-1:0] queued_q;
  logic                             retry_empty;
  logic                             retry_full;
  logic                             retry_pop;
  logic                             retry_push;
  logic                             retry_want;
  logic                             head_leaving;
  logic [               SNIP_W-1:0] retry_head;
  logic [               SNIP_W-1:0] s1_snippet;
  logic [$clog2(RETRY_DEPTH+1)-1:0] retry_count;

  assign s1_snippet   = s1_verdict_q.meta.snippet;
  assign retry_pop    = fm.retry_pop && !retry_empty;
  assign head_leaving = retry_pop && (retry_head == s1_snippet);
  assign retry_want   = s1_keep_q && (s1_verdict_q.meta.vclass == CLASS_FIRST);
  assign retry_push   = retry_want && !retry_full && (!queued_q[s1_snippet] || head_leaving);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (retry_pop) begin
        queued_q[retry_head] <= 1'b0;
      end
      if (retry_push) begin
        queued_q[s1_snippet] <= 1'b1;
      end
    end
  end

  cist_fifo #(
      .WIDTH(SNIP_W),
      .DEPTH(RETRY_DEPTH)
  ) u_retry (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (retry_push),
      .wdata_i(s1_snippet),
      .full_o (retry_full),
      .pop_i  (retry_pop),
      .rdata_o(retry_head),
      .empty_o(retry_empty),
      .count_o(retry_count)
  );

  assign fm.retry_valid   = !retry_empty;
  assign fm.retry_snippet = retry_head;

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  logic                               log_want;
  logic                               log_push;
  logic                               log_lost;
  logic                               log_full;
  logic                               log_empty;
  logic                               log_pop;
  verdict_t                           log_head;
  logic     [$clog2(LOG_DEPTH+1)-1:0] log_count;
  logic     [         OVERFLOW_W-1:0] overflow_q;

  assign log_want = s1_keep_q && (s1_verdict_q.meta.vclass != CLASS_PASS);
  assign log_push = log_want && !log_full;
  assign log_lost = log_want && log_full;
  assign log_pop  = log.pop && !log_empty;

  cist_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (log_push),
      .wdata_i(s1_verdict_q),
      .full_o (log_full),
      .pop_i  (log_pop),
      .rdata_o(log_head),
      .empty_o(log_empty),
      .count_o(log_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if (log_lost && (overflow_q != '1)) begin
      overflow_q <= overflow_q + OVERFLOW_W'(1);
    end
  end

  assign log.head_valid = !log_empty;
  assign log.head       = log_empty ? '0 : log_head;
  assign log.count      = 8'(log_count);
  assign log.overflow   = overflow_q;

  // ==========================================================================
  // Interrupt events
  // ==========================================================================

  logic [IRQ_W-1:0] irq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q                   <= '0;
      irq_q[IRQ_QUARANTINE]   <= s1_keep_q && (s1_verdict_q.meta.vclass == CLASS_PERMANENT);
      irq_q[IRQ_LOG]          <= log_push;
      irq_q[IRQ_LOG_OVERFLOW] <= log_lost;
      irq_q[IRQ_RETRY_DROP]   <= fm.retry_pop && fm.retry_drop;
    end
  end

  assign log.irq_set = irq_q;

  // Queue depth is visible through empty and full alone
  logic unused_count;
  assign unused_count = ^retry_count;

endmodule
