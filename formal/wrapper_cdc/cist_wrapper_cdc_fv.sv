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

  cist_wrapper_cdc_ports u_ports (
      .wrck_i     (wrck_i),
      .wrst_ni    (wrst_ni),
      .acc_start_i(acc_start_i),
      .acc_busy_o (acc_busy),
      .acc_done_o (acc_done),
      .push_i     (push_i),
      .push_sof_i (push_sof_i),
      .push_data_i({63'd0, push_word_i}),
      .fifo_full_o(fifo_full),
      .link_up_o  (link_up),
      .mgr_up_o   (mgr_up),
      .mgr_down_o (mgr_down),
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .psel       (psel),
      .penable    (penable),
      .pready     (pready),
      .pslverr    (pslverr),
      .img_valid  (img_valid),
      .img_sof    (img_sof),
      .img_cut    (img_cut),
      .img_data   (img_data),
      .img_ready  (img_ready),
      .read_hold  (read_hold),
      .write_count(write_count),
      .read_count (read_count)
  );

  // ==========================================================================
  // Clock edges and reset rules
  // ==========================================================================

  wire clk_rise;
  wire wrck_rise;
  wire wrst_release;
  wire both_reset;
  wire started;

  cist_wrapper_reset_env u_env (
      .clk_i       (clk_i),
      .wrck_i      (wrck_i),
      .rst_ni      (rst_ni),
      .wrst_ni     (wrst_ni),
      .clk_rise    (clk_rise),
      .wrck_rise   (wrck_rise),
      .wrst_release(wrst_release),
      .both_reset  (both_reset),
      .started     (started)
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
  // Properties
  // ==========================================================================

  // Tokens pushed after A and not yet taken are all in the crossing while no
  // reset has come since A. This count is asserted with the properties, as
  // a strengthening that the prover would otherwise have to find by itself.
  wire [1:0]       fifo_count  = write_count - read_count;
  wire [GAP_W-1:0] after_a_out = taken_after + fifo_count + (img_valid && !img_cut);
  wire             count_bad   = a_taken && !a_lossy && !b_taken && since_a != GAP_MAX
                                 && taken_after != GAP_MAX && since_a != after_a_out;

  // One assertion, so that the prover works on a single output
  wire release_bad = started && wrst_release && !release_safe;

  // The pointer task checks the pointer rule alone
  always @* begin
`ifdef POINTER_ONLY
    assert (!release_bad);
`else
    assert (!(bad_phantom || bad_order || bad_gap || release_bad || count_bad));
`endif
  end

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
