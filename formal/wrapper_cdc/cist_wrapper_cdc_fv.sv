// ============================================================================
// cist_wrapper_cdc_fv.sv : image token order across the wrapper crossing
// ============================================================================

// Read with the formal flow's own Verilog reader, which has a global clock.
// Either wrapper clock may rise, fall or hold in every step, and the resets
// follow the rules of the wrapper mutant miter.

module cist_wrapper_cdc_fv (
    input wire       clk_i,
    input wire       wrck_i,
    input wire       rst_ni,
    input wire       wrst_ni,
    input wire       acc_start_i,
    input wire       push_i,
    input wire       push_sof_i,
    input wire       push_word_i,
    input wire       pready,
    input wire       pslverr,
    input wire       img_ready
);

  localparam TOKEN_W = 2;
  localparam GAP_W   = 4;
  localparam GAP_MAX = 4'd15;

  // ==========================================================================
  // Crossing
  // ==========================================================================

  wire        acc_busy;
  wire        acc_done;
  wire        fifo_full;
  wire        link_up;
  wire        mgr_up;
  wire        mgr_down;
  wire        psel;
  wire        penable;
  wire        img_valid;
  wire        img_sof;
  wire        img_cut;
  wire [63:0] img_data;
  wire        read_hold;
  wire [ 1:0] write_count;
  wire [ 1:0] read_count;
  wire [ 1:0] write_gray;
  wire [ 1:0] read_gray;
  wire [ 1:0] write_at_read_meta;
  wire [ 1:0] write_at_read;
  wire [ 1:0] read_at_write_meta;
  wire [ 1:0] read_at_write;
  wire [ 1:0] slot0_token;
  wire [ 1:0] slot1_token;
  wire        wrst_read_meta;
  wire        wrst_read;
  wire        mgr_down_meta;
  wire        mgr_down_at_wrap;
  wire [ 2:0] mgr_state_meta;
  wire [ 2:0] mgr_state_at_wrap;
  wire        wrap_down;
  wire        wrap_hold;
  wire        pending;
  wire        request;
  wire        manager_hold;
  wire        manager_echo;
  wire        image_open;
  wire        cut_pending;

  cist_wrapper_cdc_ports u_ports (
      .wrck_i            (wrck_i),
      .wrst_ni           (wrst_ni),
      .acc_start_i       (acc_start_i),
      .acc_busy_o        (acc_busy),
      .acc_done_o        (acc_done),
      .push_i            (push_i),
      .push_sof_i        (push_sof_i),
      .push_data_i       ({63'd0, push_word_i}),
      .fifo_full_o       (fifo_full),
      .link_up_o         (link_up),
      .mgr_up_o          (mgr_up),
      .mgr_down_o        (mgr_down),
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel              (psel),
      .penable           (penable),
      .pready            (pready),
      .pslverr           (pslverr),
      .img_valid         (img_valid),
      .img_sof           (img_sof),
      .img_cut           (img_cut),
      .img_data          (img_data),
      .img_ready         (img_ready),
      .read_hold         (read_hold),
      .write_count       (write_count),
      .read_count        (read_count),
      .write_gray        (write_gray),
      .read_gray         (read_gray),
      .write_at_read_meta(write_at_read_meta),
      .write_at_read     (write_at_read),
      .read_at_write_meta(read_at_write_meta),
      .read_at_write     (read_at_write),
      .slot0_token       (slot0_token),
      .slot1_token       (slot1_token),
      .wrst_read_meta    (wrst_read_meta),
      .wrst_read         (wrst_read),
      .mgr_down_meta     (mgr_down_meta),
      .mgr_down_at_wrap  (mgr_down_at_wrap),
      .mgr_state_meta    (mgr_state_meta),
      .mgr_state_at_wrap (mgr_state_at_wrap),
      .wrap_down         (wrap_down),
      .wrap_hold         (wrap_hold),
      .pending           (pending),
      .request           (request),
      .manager_hold      (manager_hold),
      .manager_echo      (manager_echo),
      .image_open        (image_open),
      .cut_pending       (cut_pending)
  );

  // ==========================================================================
  // Clock edges and reset rules
  // ==========================================================================

  wire       clk_rise;
  wire       wrck_rise;
  wire       wrst_release;
  wire       both_reset;
  wire       started;
  wire [2:0] wrst_wrcks;
  wire [2:0] wrst_clks;

  cist_wrapper_reset_env u_env (
      .clk_i       (clk_i),
      .wrck_i      (wrck_i),
      .rst_ni      (rst_ni),
      .wrst_ni     (wrst_ni),
      .clk_rise    (clk_rise),
      .wrck_rise   (wrck_rise),
      .wrst_release(wrst_release),
      .both_reset  (both_reset),
      .started     (started),
      .wrst_wrcks  (wrst_wrcks),
      .wrst_clks   (wrst_clks)
  );

  // ==========================================================================
  // Tester
  // ==========================================================================

  // The wrapper registers start an access only when none is busy and push
  // only to a crossing that is up and not full. No token is all zeros, the
  // power-up value of the FIFO slots.
  wire [TOKEN_W-1:0] push_token = {push_sof_i, push_word_i};
  wire               pushed     = push_i && wrst_ni;

  always @* begin
    if (acc_start_i) begin
      assume (wrst_ni && !acc_busy);
    end
    if (push_i) begin
      assume (wrst_ni && link_up && !fifo_full);
      assume (push_token != {TOKEN_W{1'b0}});
    end
  end

  // ==========================================================================
  // Marked tokens
  // ==========================================================================

  // A and B are arbitrary tokens, each pushed at most once and A first. Every
  // other push differs from both.
  (* anyconst *) reg [TOKEN_W-1:0] mark_a;
  (* anyconst *) reg [TOKEN_W-1:0] mark_b;

  reg             a_pushed   = 1'b0;
  reg             b_pushed   = 1'b0;
  reg [GAP_W-1:0] since_a    = 4'd0;
  reg [GAP_W-1:0] b_gap      = 4'd0;

  always @* begin
    assume (mark_a != mark_b);
    assume (mark_a != {TOKEN_W{1'b0}} && mark_b != {TOKEN_W{1'b0}});
    if (push_i && a_pushed) begin
      assume (push_token != mark_a);
    end
    if (push_i && (b_pushed || !a_pushed)) begin
      assume (push_token != mark_b);
    end
  end

  always @(posedge wrck_i) begin
    if (pushed) begin
      if (push_token == mark_a) begin
        a_pushed <= 1'b1;
      end
      if (a_pushed && since_a != GAP_MAX) begin
        since_a <= since_a + 4'd1;
      end
      if (push_token == mark_b) begin
        b_pushed <= 1'b1;
        b_gap    <= since_a;
      end
    end
  end

  // ==========================================================================
  // Losses allowed by a reset
  // ==========================================================================

  // A may be lost only to a reset of either side after its push
  reg a_lossy = 1'b0;

  always @($global_clock) begin
    if (a_pushed && (!rst_ni || !wrst_ni)) begin
      a_lossy <= 1'b1;
    end
  end



  // ==========================================================================
  // Tokens handed over
  // ==========================================================================

  wire [TOKEN_W-1:0] out_token = {img_sof, img_data[0]};
  wire               taken     = rst_ni && img_valid && img_ready && !img_cut;
  wire               cut_taken = rst_ni && img_valid && img_ready && img_cut;

  reg             a_taken     = 1'b0;
  reg             b_taken     = 1'b0;
  reg             open        = 1'b0;
  reg             open_at_a   = 1'b0;
  reg             mark_after  = 1'b0;
  reg [GAP_W-1:0] taken_after = 4'd0;
  reg             bad_phantom = 1'b0;
  reg             bad_order   = 1'b0;
  reg             bad_gap     = 1'b0;

  // An image is open from a start marker to a cut or a manager reset
  always @(posedge clk_i) begin
    if (!rst_ni || cut_taken) begin
      open <= 1'b0;
    end else if (taken && img_sof) begin
      open <= 1'b1;
    end
  end

  // After A, note whatever lets the library fetch see a gap
  always @(posedge clk_i) begin
    if (a_taken) begin
      if (!rst_ni || cut_taken || (taken && img_sof)) begin
        mark_after <= 1'b1;
      end
      if (taken && taken_after != GAP_MAX) begin
        taken_after <= taken_after + 4'd1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (taken) begin
      if (out_token == {TOKEN_W{1'b0}}) begin
        bad_phantom <= 1'b1;
      end

      if (out_token == mark_a) begin
        if (!a_pushed || a_taken || b_taken) begin
          bad_order <= 1'b1;
        end
        a_taken   <= 1'b1;
        open_at_a <= open || img_sof;
      end

      if (out_token == mark_b) begin
        if (!b_pushed || b_taken || !(a_taken || a_lossy)) begin
          bad_order <= 1'b1;
        end
        if (a_taken && open_at_a && !mark_after && !img_sof && b_gap != GAP_MAX
            && taken_after != b_gap) begin
          bad_gap <= 1'b1;
        end
        b_taken <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pointer rules
  // ==========================================================================

  // The write side leaves reset only with the reader held at zero
  wire release_safe = read_hold && read_count == 2'd0;

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Asserted with the properties, so that k-induction closes. Each one is
  // proved, none is assumed.

  function automatic [1:0] to_binary(input [1:0] gray);
    to_binary = {gray[1], gray[1] ^ gray[0]};
  endfunction

  wire [1:0] write_bin       = write_count;
  wire [1:0] read_bin        = read_count;
  wire [1:0] write_seen_meta = to_binary(write_at_read_meta);
  wire [1:0] write_seen      = to_binary(write_at_read);
  wire [1:0] read_seen_meta  = to_binary(read_at_write_meta);
  wire [1:0] read_seen       = to_binary(read_at_write);
  wire       read_side_zero  = read_bin == 2'd0 && write_seen_meta == 2'd0 && write_seen == 2'd0;

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------

  // wrst_ni of the last step, whether B may have been lost, and whether a
  // wrapper reset has come since A was pushed. After such a reset the
  // manager side must hold before the wrapper side can push again, and that
  // hold starts the cut of an open image.
  reg wrst_last  = 1'b0;
  reg b_lossy    = 1'b0;
  reg cut_owed   = 1'b0;
  reg held_since = 1'b0;
  reg b_late     = 1'b0;

  wire cut_owed_next = cut_owed || (a_pushed && !wrst_ni);

  always @($global_clock) begin
    wrst_last  <= wrst_ni;
    cut_owed   <= cut_owed_next;
    held_since <= cut_owed_next && wrst_ni && (held_since || manager_hold);
    if (b_pushed && (!rst_ni || !wrst_ni)) begin
      b_lossy <= 1'b1;
    end
  end

  always @(posedge wrck_i) begin
    if (pushed && push_token == mark_b && cut_owed) begin
      b_late <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  // In a wrapper reset either side may clear first. While the write side has
  // rewound and the reader has not, the reader can still take the entries up
  // to the write pointer it has seen. While the reader has cleared first it
  // takes nothing until the write side has cleared too.
  wire write_first = wrst_wrcks != 3'd0 && wrst_clks < 3'd3;
  wire read_first  = wrst_wrcks == 3'd0 && wrst_clks >= 3'd3 && !wrst_last;

  wire [1:0] read_end = write_first ? (wrst_read_meta ? write_seen_meta
                                                       : (wrst_read ? write_seen : read_bin))
                      : read_first  ? read_bin : write_bin;
  wire [1:0] entries  = read_end - read_bin;

  wire inv_gray   = write_gray == (write_bin ^ (write_bin >> 1))
                    && read_gray == (read_bin ^ (read_bin >> 1));

  wire inv_counts = wrst_wrcks <= 3'd4 && wrst_clks <= 3'd4
                    && (wrst_wrcks == 3'd0 || wrst_wrcks == 3'd4 || !wrst_last)
                    && (wrst_clks == 3'd0 || wrst_clks == 3'd4 || !wrst_last);

  wire inv_read_reset  = (wrst_clks < 3'd1 || !wrst_read_meta) && (wrst_clks < 3'd2 || !wrst_read)
                         && (wrst_clks < 3'd3 || read_side_zero)
                         && (wrst_read || wrst_clks == 3'd2 || read_side_zero)
                         && (wrst_read_meta || wrst_clks != 3'd0 || !wrst_read)
                         && (wrst_wrcks == 3'd0 || !wrst_last || read_side_zero);

  wire inv_write_reset = wrst_wrcks == 3'd0
                         || (write_bin == 2'd0 && read_seen_meta == 2'd0 && read_seen == 2'd0
                             && wrap_down && wrap_hold && !pending && !request
                             && mgr_state_meta == 3'd0 && mgr_state_at_wrap == 3'd0
                             && mgr_down_meta && mgr_down_at_wrap);

  wire inv_window = write_first || read_first
                    || ((write_seen - read_bin) <= (write_seen_meta - read_bin)
                        && (write_seen_meta - read_bin) <= (write_bin - read_bin)
                        && (write_bin - read_bin) <= 2'd2
                        && (write_bin - read_bin) <= (write_bin - read_seen_meta)
                        && (write_bin - read_seen_meta) <= (write_bin - read_seen)
                        && (write_bin - read_seen) <= 2'd2);

  wire inv_rewound = !write_first
                     || ((!wrst_read || (write_seen - read_bin) <= 2'd2)
                         && (!wrst_read_meta || ((write_seen_meta - read_bin) <= 2'd2
                                                 && (write_seen - read_bin) <= (write_seen_meta - read_bin))));

  // --------------------------------------------------------------------------
  // Tokens
  // --------------------------------------------------------------------------

  // Tokens in the crossing, head first: output stage, then the FIFO up to
  // the last entry the reader can still take
  wire [1:0] head_token = read_bin[0] ? slot1_token : slot0_token;
  wire [1:0] next_token = read_bin[0] ? slot0_token : slot1_token;
  wire       out_full   = img_valid && !img_cut;
  wire       cut_out    = img_valid && img_cut;
  wire       head_full  = entries >= 2'd1;
  wire       next_full  = entries >= 2'd2;
  wire [1:0] in_flight  = {1'b0, out_full} + entries;

  wire a_out  = out_full && out_token == mark_a;
  wire a_head = head_full && head_token == mark_a;
  wire a_next = next_full && next_token == mark_a;
  wire b_out  = out_full && out_token == mark_b;
  wire b_head = head_full && head_token == mark_b;
  wire b_next = next_full && next_token == mark_b;
  wire a_in   = a_out || a_head || a_next;
  wire b_in   = b_out || b_head || b_next;

  wire [1:0] a_place = a_out ? 2'd0 : (a_head ? 2'd1 : 2'd2);
  wire [1:0] b_place = b_out ? 2'd0 : (b_head ? 2'd1 : 2'd2);
  wire [1:0] b_ahead = b_place - {1'b0, !out_full};
  wire [1:0] a_behind = in_flight - a_place - 2'd1 + {1'b0, !out_full};

  wire inv_tokens = (!out_full || out_token != 2'd0) && (!head_full || head_token != 2'd0)
                    && (!next_full || next_token != 2'd0)
                    && ({1'b0, a_out} + a_head + a_next) <= 2'd1
                    && ({1'b0, b_out} + b_head + b_next) <= 2'd1
                    && (!a_in || (a_pushed && !a_taken)) && (!b_in || (b_pushed && !b_taken))
                    && (!a_pushed || a_taken || a_lossy || a_in)
                    && (!b_pushed || b_taken || b_lossy || b_in)
                    && (!b_in || a_taken || a_lossy || a_in) && (!(a_in && b_in) || a_place < b_place)
                    && (!b_taken || !a_in)
                    && (!((a_head || a_next) && cut_owed) || (!wrst_last && wrst_clks < 3'd3))
                    && (!b_late || !(a_head || a_next));

  // --------------------------------------------------------------------------
  // Counters of the tester
  // --------------------------------------------------------------------------

  wire inv_marks = (!a_taken || a_pushed) && (!b_pushed || a_pushed) && (!b_taken || b_pushed)
                   && (a_pushed || since_a == 4'd0) && (b_pushed || b_gap == 4'd0) && b_gap <= since_a
                   && (a_taken || (taken_after == 4'd0 && !mark_after && !open_at_a))
                   && (a_pushed || (!a_lossy && !cut_owed)) && (b_pushed || !b_lossy)
                   && (!cut_owed || a_lossy) && (!b_lossy || a_lossy) && (!held_since || cut_owed)
                   && (!b_late || (b_pushed && cut_owed))
                   && (!a_pushed || a_lossy || wrst_wrcks == 3'd0);

  // Pushes after A bound what is behind A, and are all accounted for until
  // a wrapper reset
  wire inv_counts_after_a =
      (!a_taken || since_a == GAP_MAX
       || {1'b0, since_a} >= {1'b0, taken_after} + {3'b000, in_flight})
      && (!a_in || since_a == GAP_MAX || {2'b00, since_a} >= a_behind)
      && (!(a_in && b_in) || {2'b00, b_gap} >= b_place - a_place - 2'd1)
      && (!(b_in && a_taken) || b_gap == GAP_MAX
          || {1'b0, b_gap} >= {1'b0, taken_after} + {3'b000, b_ahead})
      && (!a_in || cut_owed || {2'b00, a_behind} == since_a)
      && (!(a_in && b_in) || b_late || b_gap == {2'b00, b_place - a_place - 2'd1});

  // --------------------------------------------------------------------------
  // Gap and cut
  // --------------------------------------------------------------------------

  // The gap check applies once A is taken in an open image, or soon will be
  wire gap_open  = a_taken && open_at_a && !mark_after;
  wire gap_soon  = gap_open || (a_out && (open || img_sof));
  wire cut_ahead = cut_pending || cut_out || (manager_hold && image_open);

  wire inv_gap = (!(b_in && gap_open) || b_gap == GAP_MAX
                  || {1'b0, b_gap} == {1'b0, taken_after} + {3'b000, b_ahead}
                  || (b_late && cut_ahead && !b_out))
                 && (!(gap_open && !b_pushed) || cut_owed || since_a == GAP_MAX || taken_after == GAP_MAX
                     || {1'b0, since_a} == {1'b0, taken_after} + {3'b000, in_flight});

  wire inv_open = (!gap_open || open) && (!open || image_open || cut_pending || cut_out)
                  && (!(out_full && (open || img_sof)) || image_open || cut_pending);

  wire wrap_side_down = wrap_down && wrap_hold && !mgr_state_meta[2] && !mgr_state_at_wrap[2];

  wire inv_cut = (!(cut_owed && held_since && gap_soon) || cut_ahead)
                 && (!(b_late && gap_soon) || cut_ahead)
                 && (!(cut_owed && !held_since) || wrap_side_down || (wrst_wrcks == 3'd0 && !wrst_last))
                 && (!manager_echo || manager_hold);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Tokens pushed after A and not yet taken are all in the crossing while no
  // reset has come since A
  wire [1:0]       fifo_count  = write_count - read_count;
  wire [GAP_W-1:0] after_a_out = taken_after + fifo_count + (img_valid && !img_cut);
  wire             count_bad   = a_taken && !a_lossy && !b_taken && since_a != GAP_MAX
                                 && taken_after != GAP_MAX && since_a != after_a_out;

  wire release_bad = started && wrst_release && !release_safe;

  // The pointer task checks the pointer rule alone
`ifdef POINTER_ONLY
  always @* begin
    assert (!release_bad);
  end
`else
  always @* begin
    assert (!(bad_phantom || bad_order || bad_gap || release_bad || count_bad));
    assert (inv_gray && inv_counts && inv_read_reset && inv_write_reset);
    assert (inv_window && inv_rewound);
    assert (inv_tokens && inv_marks && inv_counts_after_a);
    assert (inv_gap && inv_open && inv_cut);
  end
`endif

  // ==========================================================================
  // Reach
  // ==========================================================================

  reg mgr_reset_done  = 1'b0;
  reg wrap_reset_done = 1'b0;

  always @($global_clock) begin
    if (started && !rst_ni) begin
      mgr_reset_done <= 1'b1;
    end
    if (started && !wrst_ni) begin
      wrap_reset_done <= 1'b1;
    end
  end

  always @* begin
    cover (b_taken && a_taken && !a_lossy);
    cover (b_taken && mgr_reset_done);
    cover (b_taken && wrap_reset_done);
    cover (cut_taken && a_taken);
  end

endmodule
