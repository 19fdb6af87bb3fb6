// ============================================================================
// cist_lbist_stream_fv.sv : stream port order, reservation and flush harness
// ============================================================================

module cist_lbist_stream_fv
  import cist_lbist_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    parameter  bit ORDER        = 1'b1,
    parameter  bit RESERVE      = 1'b1,
    parameter  bit FLUSH        = 1'b1,
    parameter  bit QUIET        = 1'b1,
    localparam int HDR_INDEX_W  = 1,
    localparam int OUT_DEPTH    = 6,
    localparam int COUNT_W      = 3,
    localparam int REF_W        = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Tester
    input logic                    sin_valid_i,
    input logic [NUM_CHANNELS-1:0] sin_data_i,
    input logic                    sout_ready_i,

    // Controller side of the beat link
    input logic                   accept_en_i,
    input logic                   take_i,
    input logic [            1:0] take_kind_i,
    input logic [HDR_INDEX_W-1:0] take_index_i,
    input logic                   flush_i,

    // Marked input beats A and B, held constant
    input logic [NUM_CHANNELS-1:0] mark_a_i,
    input logic [NUM_CHANNELS-1:0] mark_b_i
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  cist_lbist_beat_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .HDR_INDEX_W (HDR_INDEX_W)
  ) beat ();

  cist_lbist_resp_if #(
      .NUM_CHAINS  (NUM_CHANNELS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (1)
  ) resp ();

  cist_lbist_stat_if #(.SNAP_DEPTH(2)) stat ();

  logic                    sin_ready;
  logic                    sout_valid;
  logic [NUM_CHANNELS-1:0] sout_data;

  cist_lbist_stream #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .HDR_INDEX_W (HDR_INDEX_W)
  ) u_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat        (beat),
      .resp        (resp),
      .stat        (stat),
      .sin_valid_i (sin_valid_i),
      .sin_ready_o (sin_ready),
      .sin_data_i  (sin_data_i),
      .sout_valid_o(sout_valid),
      .sout_ready_i(sout_ready_i),
      .sout_data_o (sout_data)
  );

  assign beat.accept_en  = accept_en_i;
  assign beat.take       = take_i;
  assign beat.take_kind  = beat_e'(take_kind_i);
  assign beat.take_index = take_index_i;
  assign beat.flush      = flush_i;

  // ==========================================================================
  // Response path model
  // ==========================================================================

  // The response path registers one output beat per step, on the same reset
  // as the port and without a flush clear. Its data is the step's own data
  // here, so that an output beat carries the mark of its input beat.
  logic                    resp_valid_q;
  logic [NUM_CHANNELS-1:0] resp_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_data_q  <= '0;
    end else begin
      resp_valid_q <= beat.step_valid;
      resp_data_q  <= beat.step_data;
    end
  end

  assign resp.out_valid = resp_valid_q;
  assign resp.out_data  = resp_data_q;

  // Link outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{beat.held, beat.out_idle, beat.step_kind, beat.step_index};

  // ==========================================================================
  // Reference count
  // ==========================================================================

  // The proof starts in reset. The initial value exists for the solver only,
  // which has no other way to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic                    first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [NUM_CHANNELS-1:0] mark_a_q;
  logic [NUM_CHANNELS-1:0] mark_b_q;
  logic                    flush_prev_q;
  logic [       REF_W-1:0] fill_q;

  logic                    live;
  logic                    flushing;
  logic                    in_beat;
  logic                    out_beat;

  assign live     = !first_q;
  assign flushing = flush_i || flush_prev_q;
  assign in_beat  = sin_valid_i && sin_ready;
  assign out_beat = sout_valid && sout_ready_i;

  always_ff @(posedge clk_i) begin
    first_q  <= 1'b0;
    mark_a_q <= mark_a_i;
    mark_b_q <= mark_b_i;
  end

  // Beats accepted and not yet taken since the last reset or flush
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_prev_q <= 1'b0;
      fill_q       <= '0;
    end else begin
      flush_prev_q <= flush_i;
      fill_q       <= flushing ? '0 : fill_q + REF_W'(in_beat) - REF_W'(out_beat);
    end
  end

  // ==========================================================================
  // Marked beats
  // ==========================================================================

  typedef enum logic [1:0] {
    MARK_WAIT,
    MARK_IN,
    MARK_OUT,
    MARK_DROPPED
  } mark_e;

  // Tracker 0 follows A and tracker 1 follows B. A mark in flight counts the
  // beats ahead of it and leaves with the output beat taken when none is left.
  mark_e             a_state;
  mark_e             b_state;
  logic  [REF_W-1:0] a_ahead;
  logic  [REF_W-1:0] b_ahead;

  for (genvar m = 0; m < 2; m++) begin : g_track
    logic  [NUM_CHANNELS-1:0] mark;
    mark_e                    state_q;
    logic  [       REF_W-1:0] ahead_q;

    assign mark = (m == 0) ? mark_a_i : mark_b_i;

    always_ff @(posedge clk_i) begin
      if (first_q) begin
        state_q <= MARK_WAIT;
        ahead_q <= '0;
      end else if (!rst_ni || flushing) begin
        if (state_q == MARK_IN) begin
          state_q <= MARK_DROPPED;
        end
      end else if (in_beat && (sin_data_i == mark) && (state_q == MARK_WAIT)) begin
        state_q <= MARK_IN;
        ahead_q <= fill_q - REF_W'(out_beat);
      end else if ((state_q == MARK_IN) && out_beat) begin
        if (ahead_q == '0) begin
          state_q <= MARK_OUT;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  assign a_state = g_track[0].state_q;
  assign b_state = g_track[1].state_q;
  assign a_ahead = g_track[0].ahead_q;
  assign b_ahead = g_track[1].ahead_q;

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The controller inputs stay free. The tester offers A once and B once,
  // B only after A has been accepted.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q) begin
      assume ((mark_a_i == mark_a_q) && (mark_b_i == mark_b_q));
    end
    assume (mark_a_i != mark_b_i);

    if (a_state != MARK_WAIT) assume (!(sin_valid_i && (sin_data_i == mark_a_i)));
    if ((b_state != MARK_WAIT) || (a_state == MARK_WAIT)) begin
      assume (!(sin_valid_i && (sin_data_i == mark_b_i)));
    end
  end

  // ==========================================================================
  // Pipeline view
  // ==========================================================================

  localparam int PTR_W = $clog2(OUT_DEPTH);

  logic               held;
  logic               step;
  logic               resp_live;
  logic [COUNT_W-1:0] count;
  logic [  PTR_W-1:0] rd_ptr;
  logic [  PTR_W-1:0] wr_ptr;
  logic [  REF_W-1:0] in_flight;

  // A response beat in the cycle after the flush request is the step that was
  // in flight and is dropped by the FIFO, still held in reset.
  assign held      = u_stream.held_q;
  assign step      = u_stream.step_valid_q;
  assign resp_live = resp_valid_q && !flush_prev_q;
  assign count     = u_stream.u_out_fifo.count_q;
  assign rd_ptr    = u_stream.u_out_fifo.rd_ptr_q;
  assign wr_ptr    = u_stream.u_out_fifo.wr_ptr_q;
  assign in_flight = REF_W'(held) + REF_W'(step) + REF_W'(resp_live) + REF_W'(count);

  // ==========================================================================
  // Order and integrity
  // ==========================================================================

  if (ORDER) begin : g_order
    for (genvar m = 0; m < 2; m++) begin : g_mark
      logic  [NUM_CHANNELS-1:0] mark;
      mark_e                    state;
      logic  [       REF_W-1:0] ahead;

      assign mark  = (m == 0) ? mark_a_i : mark_b_i;
      assign state = (m == 0) ? a_state : b_state;
      assign ahead = (m == 0) ? a_ahead : b_ahead;

      // The mark is offered exactly when no beat is ahead of it
      a_head :
      assert property (@(posedge clk_i)
        !(live && (state == MARK_IN) && (ahead == '0) && sout_valid)
        || (sout_data == mark));

      a_once :
      assert property (@(posedge clk_i)
        !(live && sout_valid && (sout_data == mark))
        || ((state == MARK_IN) && (ahead == '0)));

      a_not_lost :
      assert property (@(posedge clk_i) !(live && (state == MARK_IN)) || (ahead < fill_q));
    end

    a_b_after_a :
    assert property (@(posedge clk_i)
      !(live && sout_valid && (sout_data == mark_b_i))
      || (a_state == MARK_OUT) || (a_state == MARK_DROPPED));

    a_one_per_beat :
    assert property (@(posedge clk_i) !live || (in_flight == fill_q));
  end

  // ==========================================================================
  // Reservation
  // ==========================================================================

  if (RESERVE) begin : g_reserve
    a_no_overflow :
    assert property (@(posedge clk_i)
      !(live && rst_ni && !flushing && resp.out_valid) || !u_stream.out_full);

    a_reserve_bound :
    assert property (@(posedge clk_i)
      !live || ((in_flight <= REF_W'(OUT_DEPTH)) && (u_stream.outstanding_q <= COUNT_W'(OUT_DEPTH))));

    a_accept_room :
    assert property (@(posedge clk_i) !(live && in_beat) || (fill_q < REF_W'(OUT_DEPTH)));

    a_reserve_exact :
    assert property (@(posedge clk_i) !live || (REF_W'(u_stream.outstanding_q) == in_flight));
  end

  // ==========================================================================
  // Flush
  // ==========================================================================

  if (FLUSH) begin : g_flush
    a_flush_flag :
    assert property (@(posedge clk_i) !live || (stat.flushing == flushing));

    a_flush_quiet :
    assert property (@(posedge clk_i) !(live && flushing) || (!sin_ready && !sout_valid));

    a_flush_empty :
    assert property (@(posedge clk_i)
      !(live && flush_prev_q && !flushing)
      || (!held && !step && !resp_valid_q && (count == '0) && (u_stream.outstanding_q == '0)
          && !sout_valid));

    for (genvar m = 0; m < 2; m++) begin : g_mark
      logic  [NUM_CHANNELS-1:0] mark;
      mark_e                    state;

      assign mark  = (m == 0) ? mark_a_i : mark_b_i;
      assign state = (m == 0) ? a_state : b_state;

      a_flushed_stays :
      assert property (@(posedge clk_i)
        !(live && (state == MARK_DROPPED) && sout_valid) || (sout_data != mark));
    end
  end

  // ==========================================================================
  // Reset and run window
  // ==========================================================================

  if (QUIET) begin : g_quiet
    a_reset_quiet :
    assert property (@(posedge clk_i) rst_ni || (!sin_ready && !sout_valid));

    a_run_only :
    assert property (@(posedge clk_i) !sin_ready || (rst_ni && accept_en_i && !flushing));

    a_ready_blocked :
    assert property (@(posedge clk_i) !(sin_ready && held) || take_i);

    a_accept_flags :
    assert property (@(posedge clk_i) (beat.in_accept == in_beat) && (beat.out_accept == out_beat));
  end

  // ==========================================================================
  // Invariants for the induction step
  // ==========================================================================

  // Slot that is the given number of entries behind the head
  function automatic logic [PTR_W-1:0] slot_after(input logic [PTR_W-1:0] head,
                                                  input logic [REF_W-1:0] ahead);
    return PTR_W'((32'(head) + 32'(ahead)) % OUT_DEPTH);
  endfunction

  always_comb begin
    if (live) begin
      a_inv_ptr : assert (wr_ptr == slot_after(rd_ptr, REF_W'(count)));
      a_inv_range : assert ((32'(rd_ptr) < OUT_DEPTH) && (count <= COUNT_W'(OUT_DEPTH)));
      a_inv_flush : assert (u_stream.flush_q == flush_prev_q);
      if (flush_prev_q) begin
        a_inv_cleared :
        assert (!held && !step && (count == '0) && (u_stream.outstanding_q == '0)
                && (fill_q == '0) && (rd_ptr == '0));
      end
      a_inv_fill :
      assert ((fill_q == in_flight) && (REF_W'(u_stream.outstanding_q) == fill_q)
              && (fill_q <= REF_W'(OUT_DEPTH)));
      a_inv_order :
      assert (((b_state == MARK_WAIT) || (a_state != MARK_WAIT))
              && (!((a_state == MARK_IN) && (b_state == MARK_IN))
                  || (a_ahead < b_ahead)));
    end
  end

  // Where each mark sits: in the FIFO while beats ahead of it are there,
  // otherwise in the first, second or third valid stage of response, step
  // and input stage, oldest first.
  for (genvar m = 0; m < 2; m++) begin : g_where
    logic  [NUM_CHANNELS-1:0] mark;
    mark_e                    state;
    logic  [       REF_W-1:0] ahead;

    assign mark  = (m == 0) ? mark_a_i : mark_b_i;
    assign state = (m == 0) ? a_state : b_state;
    assign ahead = (m == 0) ? a_ahead : b_ahead;

    logic             in_fifo;
    logic [PTR_W-1:0] slot;
    logic [REF_W-1:0] rank;
    logic             at_resp;
    logic             at_step;
    logic             at_held;
    logic             marked_in;

    assign marked_in = (state == MARK_IN);
    assign in_fifo   = marked_in && (ahead < REF_W'(count));
    assign slot      = slot_after(rd_ptr, ahead);
    assign rank      = ahead - REF_W'(count);
    assign at_resp   = marked_in && !in_fifo && resp_live && (rank == '0);
    assign at_step   = marked_in && !in_fifo && step && (rank == REF_W'(resp_live));
    assign at_held   = marked_in && !in_fifo && held && (rank == REF_W'(resp_live) + REF_W'(step));

    always_comb begin
      if (live) begin
        if (marked_in) begin
          a_inv_placed :
          assert ((ahead < fill_q)
                  && (in_fifo ? (u_stream.u_out_fifo.slots_q[slot] == mark)
                    : ((at_resp && (resp_data_q == mark))
                       || (at_step && (u_stream.step_data_q == mark))
                       || (at_held && (u_stream.held_data_q == mark)))));
        end
        if (resp_live && !at_resp) begin
          a_inv_resp_other : assert (resp_data_q != mark);
        end
        if (step && !at_step) begin
          a_inv_step_other : assert (u_stream.step_data_q != mark);
        end
        if (held && !at_held) begin
          a_inv_held_other : assert (u_stream.held_data_q != mark);
        end
      end
    end

    // Every held FIFO entry other than the mark's own slot differs from it
    for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_slot
      logic [REF_W-1:0] place;

      assign place = REF_W'((32'(entry) + OUT_DEPTH - 32'(rd_ptr)) % OUT_DEPTH);

      always_comb begin
        if (live && (place < REF_W'(count)) && !(in_fifo && (PTR_W'(entry) == slot))) begin
          a_inv_slot_other : assert (u_stream.u_out_fifo.slots_q[entry] != mark);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_full :
  cover property (@(posedge clk_i) live && rst_ni && u_stream.out_full);

  c_flush_outstanding :
  cover property (@(posedge clk_i) live && rst_ni && flush_i && !flush_prev_q && held && step
                  && (count >= 3'd2));

  c_stalled_output :
  cover property (@(posedge clk_i) live && rst_ni && sout_valid && !sout_ready_i && !sin_ready
                  && (u_stream.outstanding_q == COUNT_W'(OUT_DEPTH)));

  c_both_out :
  cover property (@(posedge clk_i) live && (a_state == MARK_OUT) && (b_state == MARK_OUT));

  c_b_after_flush :
  cover property (@(posedge clk_i) live && (a_state == MARK_DROPPED) && (b_state == MARK_OUT));

endmodule
