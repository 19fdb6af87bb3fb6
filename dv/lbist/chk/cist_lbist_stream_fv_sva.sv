// ============================================================================
// cist_lbist_stream_fv_sva.sv : stream port proof properties in simulation
// ============================================================================

module cist_lbist_stream_fv_sva #(
    parameter int NUM_CHANNELS = 8,
    parameter int OUT_DEPTH    = 6,
    parameter int OUT_COUNT_W  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic                    sin_valid_i,
    input logic                    sin_ready_o,
    input logic                    sout_valid_o,
    input logic                    sout_ready_i,
    input logic [NUM_CHANNELS-1:0] sout_data_o,

    // Links
    input logic                    accept_en,
    input logic                    take,
    input logic                    flush,
    input logic                    in_accept,
    input logic                    out_accept,
    input logic                    flushing,
    input logic                    step_valid,
    input logic                    resp_out_valid,
    input logic [NUM_CHANNELS-1:0] resp_out_data,

    // Internal state
    input logic                   held_q,
    input logic [OUT_COUNT_W-1:0] outstanding_q,
    input logic                   out_full,
    input logic                   out_empty,
    input logic [OUT_COUNT_W-1:0] out_count
);

  localparam int TAG_W = 16;
  localparam int RING = 8;
  localparam int RING_W = $clog2(RING);

  // ==========================================================================
  // Beat numbers
  // ==========================================================================

  // Every input beat is numbered from zero after each reset or flush, and the
  // number travels with it to the output. This marks every beat at once, so
  // any pair plays the part of the two marks of the proof.
  logic                    in_beat;
  logic                    out_beat;
  logic                    move;
  logic                    push;

  logic [       TAG_W-1:0] accepted_q;
  logic [       TAG_W-1:0] taken_q;
  logic [       TAG_W-1:0] held_tag_q;
  logic [       TAG_W-1:0] step_tag_q;
  logic [       TAG_W-1:0] resp_tag_q;
  logic [       TAG_W-1:0] ring_tag_q [RING];
  logic [NUM_CHANNELS-1:0] ring_data_q[RING];
  logic [      RING_W-1:0] ring_wr_q;
  logic [      RING_W-1:0] ring_rd_q;
  logic [       TAG_W-1:0] head_tag;
  logic [NUM_CHANNELS-1:0] head_data;

  assign in_beat   = sin_valid_i && sin_ready_o;
  assign out_beat  = sout_valid_o && sout_ready_i;
  assign move      = held_q && take;
  assign push      = rst_ni && !flushing && resp_out_valid;
  assign head_tag  = ring_tag_q[ring_rd_q];
  assign head_data = ring_data_q[ring_rd_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flushing) begin
      accepted_q <= '0;
      taken_q    <= '0;
      ring_wr_q  <= '0;
      ring_rd_q  <= '0;
    end else begin
      if (in_beat) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (out_beat) begin
        taken_q   <= taken_q + 1'b1;
        ring_rd_q <= ring_rd_q + 1'b1;
      end
      if (push) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_beat) begin
      held_tag_q <= accepted_q;
    end
    if (move) begin
      step_tag_q <= held_tag_q;
    end
    resp_tag_q <= step_tag_q;
    if (push) begin
      ring_tag_q[ring_wr_q]  <= resp_tag_q;
      ring_data_q[ring_wr_q] <= resp_out_data;
    end
  end

  // Beats between the handshakes, and beats held by the unit
  logic [TAG_W-1:0] owed;
  logic [TAG_W-1:0] in_flight;

  assign owed = accepted_q - taken_q;
  assign in_flight = TAG_W'(held_q) + TAG_W'(step_valid) + TAG_W'(resp_out_valid) + TAG_W'(out_count);

  // ==========================================================================
  // Order and integrity
  // ==========================================================================

  a_fv_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_beat |-> (head_tag == taken_q) && (sout_data_o == head_data) && (ring_wr_q != ring_rd_q))
  else $error("%m: output beat %0d is not the next input beat's", taken_q);

  a_fv_one_per_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flushing |-> (in_flight == owed))
  else $error("%m: %0d beats owed, %0d in flight", owed, in_flight);

  // The proof models the response path as one register stage, so check it
  logic rst_nq;
  logic step_valid_q;

  always_ff @(posedge clk_i) begin
    rst_nq       <= rst_ni;
    step_valid_q <= step_valid;
  end

  a_fv_resp_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_nq |-> (resp_out_valid == step_valid_q))
  else $error("%m: response beat not one cycle after its step");

  // ==========================================================================
  // Reservation
  // ==========================================================================

  a_fv_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !out_full)
  else $error("%m: output beat pushed into a full FIFO");

  a_fv_reserve_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_flight <= TAG_W'(OUT_DEPTH)) && (outstanding_q <= OUT_COUNT_W'(OUT_DEPTH)))
  else $error("%m: %0d beats reserved or held", in_flight);

  a_fv_accept_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_beat |-> (owed < TAG_W'(OUT_DEPTH)))
  else $error("%m: beat accepted with %0d owed", owed);

  a_fv_reserve_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flushing |-> (TAG_W'(outstanding_q) == in_flight))
  else $error("%m: reservation %0d, beats in flight %0d", outstanding_q, in_flight);

  // ==========================================================================
  // Flush
  // ==========================================================================

  logic flush_q;

  always_ff @(posedge clk_i) begin
    flush_q <= rst_ni && flush;
  end

  a_fv_flush_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flushing == (flush || flush_q))
  else $error("%m: flushing flag is not the request and the cycle after");

  a_fv_flush_quiet :
  assert property (@(posedge clk_i) flushing |-> !sin_ready_o && !sout_valid_o)
  else $error("%m: ready or valid high during a flush");

  a_fv_flush_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flushing && !flush |=> !held_q && !step_valid && !resp_out_valid && out_empty
      && (outstanding_q == '0) && !sout_valid_o)
  else $error("%m: a beat is left after the flush");

  // A beat from before the flush would come out with no beat owed
  a_fv_flushed_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_beat |-> (owed != '0))
  else $error("%m: output beat with none owed");

  // ==========================================================================
  // Reset and run window
  // ==========================================================================

  a_fv_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !sin_ready_o && !sout_valid_o)
  else $error("%m: ready or valid high in reset");

  a_fv_run_only :
  assert property (@(posedge clk_i) sin_ready_o |-> rst_ni && accept_en && !flushing)
  else $error("%m: ready outside the controller's run window");

  a_fv_ready_blocked :
  assert property (@(posedge clk_i) sin_ready_o && held_q |-> take)
  else $error("%m: ready while the input stage holds a beat that cannot move on");

  a_fv_accept_flags :
  assert property (@(posedge clk_i) (in_accept == in_beat) && (out_accept == out_beat))
  else $error("%m: beat link flags differ from the handshakes");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_fv_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_full);

  c_fv_flush_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && (owed != '0));

  c_fv_stalled_output :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sout_valid_o && !sout_ready_i);

endmodule

bind cist_lbist_stream cist_lbist_stream_fv_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .OUT_DEPTH   (OUT_DEPTH),
    .OUT_COUNT_W (OUT_COUNT_W)
) u_fv_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sin_valid_i   (sin_valid_i),
    .sin_ready_o   (sin_ready_o),
    .sout_valid_o  (sout_valid_o),
    .sout_ready_i  (sout_ready_i),
    .sout_data_o   (sout_data_o),
    .accept_en     (beat.accept_en),
    .take          (beat.take),
    .flush         (beat.flush),
    .in_accept     (beat.in_accept),
    .out_accept    (beat.out_accept),
    .flushing      (stat.flushing),
    .step_valid    (beat.step_valid),
    .resp_out_valid(resp.out_valid),
    .resp_out_data (resp.out_data),
    .held_q        (held_q),
    .outstanding_q (outstanding_q),
    .out_full      (out_full),
    .out_empty     (out_empty),
    .out_count     (out_count)
);
