// ============================================================================
// cist_fault_mgr_fv.sv : pass map recording proof harness
// ============================================================================

module cist_fault_mgr_fv
  import cist_pkg::*;
#(
    parameter int NUM_CLUSTERS = 1,
    parameter bit REACH        = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Verdict intake
    input logic     verdict_valid_i,
    input verdict_t verdict_i,

    // Sequencer
    input logic               epoch_open_i,
    input logic [EPOCH_W-1:0] epoch_tag_i,
    input logic               epoch_close_i,
    input logic               need_req_i,
    input logic [ SNIP_W-1:0] need_snippet_i,
    input logic               retry_pop_i,
    input logic               retry_drop_i,

    // Register file
    input logic              log_pop_i,
    input logic              pass_req_i,
    input logic              pass_prev_i,
    input logic [SNIP_W-1:0] pass_snippet_i,

    // Marked core and snippet, held constant
    input logic [CORE_ID_W-1:0] mark_core_i,
    input logic [   SNIP_W-1:0] mark_snippet_i
);

  localparam int NUM_CORES = NUM_CLUSTERS * CORES_PER_CLUSTER;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  cist_verdict_if intake ();
  cist_fm_if fm ();
  cist_log_if log ();

  cist_fault_mgr #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_fm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .verdict(intake),
      .fm     (fm),
      .log    (log)
  );

  assign intake.valid     = verdict_valid_i;
  assign intake.verdict   = verdict_i;
  assign fm.epoch_open    = epoch_open_i;
  assign fm.epoch_tag     = epoch_tag_i;
  assign fm.epoch_close   = epoch_close_i;
  assign fm.need_req      = need_req_i;
  assign fm.need_snippet  = need_snippet_i;
  assign fm.retry_pop     = retry_pop_i;
  assign fm.retry_drop    = retry_drop_i;
  assign log.pop          = log_pop_i;
  assign log.pass_req     = pass_req_i;
  assign log.pass_prev    = pass_prev_i;
  assign log.pass_snippet = pass_snippet_i;

  // Unit outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{fm.need_rvalid, fm.need_passed, fm.retry_snippet, fm.idle,
                            log.head_valid, log.head, log.count, log.overflow, log.pass_rvalid,
                            log.pass_rdata, log.irq_set};

  // ==========================================================================
  // Previous cycle and sequencer state
  // ==========================================================================

  // The proof starts in reset. The initial value exists for the solver only,
  // which has no other way to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic                     first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                     rst_nq;
  logic                     stall_q;
  verdict_t                 verdict_q;
  logic                     need_wait_q;
  logic     [   SNIP_W-1:0] need_snippet_q;
  logic                     pass_wait_q;
  logic                     pass_prev_q;
  logic     [   SNIP_W-1:0] pass_snippet_q;
  logic     [CORE_ID_W-1:0] mark_core_q;
  logic     [   SNIP_W-1:0] mark_snippet_q;

  always_ff @(posedge clk_i) begin
    first_q        <= 1'b0;
    rst_nq         <= rst_ni;
    stall_q        <= intake.valid && !intake.ready;
    verdict_q      <= intake.verdict;
    need_wait_q    <= fm.need_req && !fm.need_gnt;
    need_snippet_q <= fm.need_snippet;
    pass_wait_q    <= log.pass_req && !log.pass_gnt;
    pass_prev_q    <= log.pass_prev;
    pass_snippet_q <= log.pass_snippet;
    mark_core_q    <= mark_core_i;
    mark_snippet_q <= mark_snippet_i;
  end

  logic settled;

  assign settled = !first_q && rst_nq && rst_ni;

  // The sequencer opens an epoch when none is open, closes the open one, and
  // waits for each to finish.
  typedef enum logic [1:0] {
    SEQ_CLOSED,
    SEQ_OPENING,
    SEQ_OPEN,
    SEQ_CLOSING
  } seq_state_e;

  seq_state_e               seq_q;
  logic       [EPOCH_W-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_q <= SEQ_CLOSED;
      tag_q <= '0;
    end else begin
      unique case (seq_q)
        SEQ_CLOSED: begin
          if (fm.epoch_open) begin
            seq_q <= SEQ_OPENING;
            tag_q <= fm.epoch_tag;
          end
        end
        SEQ_OPENING: if (fm.open_done) seq_q <= SEQ_OPEN;
        SEQ_OPEN: if (fm.epoch_close) seq_q <= SEQ_CLOSING;
        default: if (fm.close_done) seq_q <= SEQ_CLOSED;
      endcase
    end
  end

  // ==========================================================================
  // Marked bit
  // ==========================================================================

  logic take;
  logic pass_in;
  logic bit_set;
  logic passed_q;
  logic recorded_q;
  logic sets_q;

  assign take = intake.valid && intake.ready;

  // A pass of the marked core and snippet for the open epoch
  assign pass_in = take && fm.accepting && (intake.verdict.meta.epoch == tag_q)
                   && (intake.verdict.meta.core == mark_core_i)
                   && (intake.verdict.meta.snippet == mark_snippet_i)
                   && ((intake.verdict.meta.vclass == CLASS_PASS)
                       || (intake.verdict.meta.vclass == CLASS_TRANSIENT));

  // A write that sets the marked bit in the current map
  assign bit_set = u_fm.row_write && (u_fm.s1_verdict_q.meta.core == mark_core_i)
                   && (u_fm.s1_verdict_q.meta.snippet == mark_snippet_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fm.epoch_open) begin
      passed_q   <= 1'b0;
      recorded_q <= 1'b0;
      sets_q     <= 1'b0;
    end else begin
      if (pass_in) passed_q <= 1'b1;
      recorded_q <= passed_q;
      if (bit_set) sets_q <= 1'b1;
    end
  end

  // Marked row and last read of each map. At the full library size the map
  // is the one-row macro model, and at a reduced size the flop array.
  logic [MAX_CORES-1:0] map_row [2];
  logic [MAX_CORES-1:0] map_read[2];

  for (genvar m = 0; m < 2; m++) begin : g_rows
    if (LIB_ENTRIES == 256) begin : g_macro
      assign map_row[m]  = u_fm.u_map.g_map[m].u_ram.g_256x64.u_macro.row_q;
      assign map_read[m] = u_fm.u_map.g_map[m].u_ram.g_256x64.u_macro.rd_out;
    end else begin : g_flops
      assign map_row[m]  = u_fm.u_map.g_map[m].u_ram.g_flops.words_q[mark_snippet_i];
      assign map_read[m] = u_fm.u_map.g_map[m].u_ram.g_flops.rdata_q;
    end
  end

  // Marked bit of the map that holds the open or the last closed epoch. The
  // maps swap in the cycle before close_done.
  logic cur_bit;
  logic prev_bit;
  logic held_bit;

  assign cur_bit  = u_fm.u_map.cur_sel_q ? map_row[1][mark_core_i] : map_row[0][mark_core_i];
  assign prev_bit = u_fm.u_map.cur_sel_q ? map_row[0][mark_core_i] : map_row[1][mark_core_i];
  assign held_bit = ((seq_q == SEQ_CLOSED) || fm.close_done) ? prev_bit : cur_bit;

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q) begin
      assume ((mark_core_i == mark_core_q) && (mark_snippet_i == mark_snippet_q));
    end
    assume (32'(mark_core_i) < NUM_CORES);

    // Epoch commands follow the sequencer state
    if (epoch_open_i) assume (seq_q == SEQ_CLOSED);
    if (epoch_close_i) assume (seq_q == SEQ_OPEN);

    // Requests are held until taken
    if (settled && stall_q) assume (verdict_valid_i && (verdict_i == verdict_q));
    if (settled && need_wait_q) assume (need_req_i && (need_snippet_i == need_snippet_q));
    if (settled && pass_wait_q) begin
      assume (pass_req_i && (pass_prev_i == pass_prev_q) && (pass_snippet_i == pass_snippet_q));
    end

    if (retry_drop_i) assume (retry_pop_i);
    if (retry_pop_i) assume (fm.retry_valid);
  end

  // ==========================================================================
  // Recorded exactly once
  // ==========================================================================

  a_set_once :
  assert property (@(posedge clk_i) !(settled && bit_set) || !sets_q);

  a_set_by_pass :
  assert property (@(posedge clk_i) !(settled && bit_set) || passed_q);

  a_recorded :
  assert property (@(posedge clk_i) !(settled && recorded_q) || held_bit);

  // ==========================================================================
  // Invariants for the induction step
  // ==========================================================================

  logic s1_marked;
  logic cur_read_bit;

  assign s1_marked = u_fm.s1_update_q && (u_fm.s1_verdict_q.meta.core == mark_core_i)
                     && (u_fm.s1_verdict_q.meta.snippet == mark_snippet_i);
  assign cur_read_bit = u_fm.u_map.cur_sel_q ? map_read[1][mark_core_i] : map_read[0][mark_core_i];

  // These also hold in the first cycle after a reset
  logic live;

  assign live = !first_q && rst_ni;

  always_comb begin
    if (live) begin
      a_inv_tag : assert (u_fm.tag_q == tag_q);
      if (u_fm.u_map.clear_both_q) begin
        a_inv_reset_clear :
        assert (u_fm.u_map.clear_active_q && !sets_q && !passed_q && !recorded_q
                                    && !u_fm.open_clear_q
                                    && ((seq_q == SEQ_CLOSED) || (seq_q == SEQ_OPENING)));
      end
      if (seq_q == SEQ_OPEN) begin
        a_inv_open :
        assert (u_fm.accepting_q && !u_fm.u_map.clear_active_q
                             && !u_fm.close_pending_q && !u_fm.open_pending_q
                             && !u_fm.open_clear_q);
      end
      if (seq_q == SEQ_OPENING) begin
        a_inv_opening :
        assert (!passed_q && !sets_q && !u_fm.s1_update_q && !u_fm.close_pending_q
                                && (fm.open_done ? (u_fm.accepting_q && !u_fm.open_pending_q
                                                    && !u_fm.open_clear_q)
                                                 : (!u_fm.accepting_q
                                                    && (u_fm.open_pending_q != u_fm.open_clear_q))));
      end
      a_inv_clear :
      assert (u_fm.open_clear_q == (u_fm.u_map.clear_active_q && !u_fm.u_map.clear_both_q));
      if (u_fm.open_pending_q && !u_fm.u_map.clear_both_q) begin
        a_inv_open_wait : assert (!u_fm.u_map.clear_active_q);
      end
      if (seq_q == SEQ_CLOSING) begin
        a_inv_closing :
        assert (!u_fm.accepting_q && !u_fm.open_pending_q && !u_fm.open_clear_q
                                && (u_fm.close_pending_q || fm.close_done));
      end
      if (seq_q == SEQ_CLOSED) begin
        a_inv_closed :
        assert (!u_fm.s1_update_q && !u_fm.accepting_q && !u_fm.close_pending_q
                               && !u_fm.open_pending_q && !u_fm.open_clear_q);
      end
      if (sets_q) begin
        a_inv_sets : assert (held_bit);
      end
      if (s1_marked) begin
        a_inv_s1 :
        assert (passed_q && (cur_read_bit == cur_bit) && !fm.close_done
                           && ((seq_q == SEQ_OPEN) || (seq_q == SEQ_CLOSING)));
      end
      if (passed_q && !recorded_q) begin
        a_inv_pending : assert (s1_marked || held_bit);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // Both map clears take LIB_ENTRIES cycles, too deep for a cover search. With
  // REACH set, a bounded search must instead break this assertion, which
  // shows a second pass of the marked bit after the first was recorded.
  if (REACH) begin : g_reach
    a_no_second_pass :
    assert property (@(posedge clk_i) !(settled && sets_q && recorded_q && pass_in));
  end

endmodule
